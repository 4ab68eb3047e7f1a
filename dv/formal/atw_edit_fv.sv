// Egress editor proof harness

`include "atw_defs.vh"

module atw_edit_fv #(
    parameter NUM_PORTS   = 2,
    parameter NUM_DOMAINS = 1
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   port_rst,
    input wire                   port_speed,
    input wire [`ATW_TIME_W-1:0] local_time,

    input wire [            NUM_DOMAINS-1:0] cfg_dom_enable,
    input wire [          NUM_DOMAINS*8-1:0] cfg_dom_number,
    input wire [          NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    input wire [NUM_DOMAINS*`ATW_RATE_W-1:0] dom_rate_ratio,

    input wire                       reg_valid,
    input wire                       reg_write,
    input wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input wire [`ATW_REG_DATA_W-1:0] reg_wdata,

    input wire                    s_valid,
    input wire [ `ATW_BEAT_W-1:0] s_data,
    input wire                    s_sof,
    input wire                    s_eof,
    input wire                    s_odd,
    input wire                    s_err,
    input wire                    s_local,
    input wire [`ATW_TXREQ_W-1:0] s_req,
    input wire                    s_transit,
    input wire [   `ATW_TS_W-1:0] s_ts,
    input wire [ `ATW_PORT_W-1:0] s_in_port,
    input wire                    s_sw_req,
    input wire [            15:0] s_sw_tag,

    input wire                    m_phy_tx_ready,
    input wire                    m_phy_tx_phase_valid,
    input wire [`ATW_PHASE_W-1:0] m_phy_tx_phase,

    input wire                 tx_ts_valid,
    input wire [`ATW_TS_W-1:0] tx_ts_local,
    input wire [`ATW_TS_W-1:0] tx_ts_dom,

    input wire [NUM_PORTS*`ATW_IVL_W-1:0] link_delay,

    input wire                        mul_req_ready,
    input wire                        mul_rsp_valid,
    input wire [    `ATW_MUL_P_W-1:0] mul_rsp_product,
    input wire [`ATW_ARITH_TAG_W-1:0] mul_rsp_tag,

    input wire mark
);

    wire                        s_ready;
    wire [`ATW_REG_DATA_W-1:0] reg_rdata;
    wire                        reg_hit;
    wire                        m_phy_tx_valid;
    wire [    `ATW_BEAT_W-1:0] m_phy_tx_data;
    wire                        m_phy_tx_sof;
    wire                        m_phy_tx_eof;
    wire                        m_phy_tx_odd;
    wire                        m_phy_tx_err;
    wire                        tx_sof;
    wire [  `ATW_HANDLE_W-1:0] tx_handle;
    wire [                15:0] tx_seq;
    wire [     `ATW_DOM_W-1:0] tx_dom;
    wire [   `ATW_EPOCH_W-1:0] tx_dom_epoch;
    wire                        tx_rec_req;
    wire                        tx_sw_req;
    wire [                15:0] tx_sw_tag;
    wire                        mul_req_valid;
    wire [    `ATW_MUL_A_W-1:0] mul_req_a;
    wire [    `ATW_MUL_B_W-1:0] mul_req_b;
    wire [`ATW_ARITH_TAG_W-1:0] mul_req_tag;

    atw_edit #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .port_index          ({`ATW_PORT_W{1'b0}}),
        .port_rst            (port_rst),
        .port_speed          (port_speed),
        .local_time          (local_time),
        .cfg_dom_enable      (cfg_dom_enable),
        .cfg_dom_number      (cfg_dom_number),
        .cfg_dom_major_sdo   (cfg_dom_major_sdo),
        .dom_rate_ratio      (dom_rate_ratio),
        .reg_valid           (reg_valid),
        .reg_write           (reg_write),
        .reg_addr            (reg_addr),
        .reg_wdata           (reg_wdata),
        .reg_rdata           (reg_rdata),
        .reg_hit             (reg_hit),
        .s_valid             (s_valid),
        .s_data              (s_data),
        .s_sof               (s_sof),
        .s_eof               (s_eof),
        .s_odd               (s_odd),
        .s_err               (s_err),
        .s_ready             (s_ready),
        .s_local             (s_local),
        .s_req               (s_req),
        .s_transit           (s_transit),
        .s_ts                (s_ts),
        .s_in_port           (s_in_port),
        .s_sw_req            (s_sw_req),
        .s_sw_tag            (s_sw_tag),
        .m_phy_tx_valid      (m_phy_tx_valid),
        .m_phy_tx_data       (m_phy_tx_data),
        .m_phy_tx_sof        (m_phy_tx_sof),
        .m_phy_tx_eof        (m_phy_tx_eof),
        .m_phy_tx_odd        (m_phy_tx_odd),
        .m_phy_tx_err        (m_phy_tx_err),
        .m_phy_tx_ready      (m_phy_tx_ready),
        .m_phy_tx_phase_valid(m_phy_tx_phase_valid),
        .m_phy_tx_phase      (m_phy_tx_phase),
        .tx_sof              (tx_sof),
        .tx_handle           (tx_handle),
        .tx_seq              (tx_seq),
        .tx_dom              (tx_dom),
        .tx_dom_epoch        (tx_dom_epoch),
        .tx_rec_req          (tx_rec_req),
        .tx_sw_req           (tx_sw_req),
        .tx_sw_tag           (tx_sw_tag),
        .tx_ts_valid         (tx_ts_valid),
        .tx_ts_local         (tx_ts_local),
        .tx_ts_dom           (tx_ts_dom),
        .link_delay          (link_delay),
        .mul_req_valid       (mul_req_valid),
        .mul_req_ready       (mul_req_ready),
        .mul_req_a           (mul_req_a),
        .mul_req_b           (mul_req_b),
        .mul_req_tag         (mul_req_tag),
        .mul_rsp_valid       (mul_rsp_valid),
        .mul_rsp_product     (mul_rsp_product),
        .mul_rsp_tag         (mul_rsp_tag)
    );

    // Start in reset
    reg started_reg = 1'b0;

    always @(posedge clk) begin
        started_reg <= 1'b1;
    end

    wire checking = started_reg;
    wire in_take = s_valid && s_ready;
    wire out_take = m_phy_tx_valid && m_phy_tx_ready;

    // Offer MAC TX frames as the specification asks: a beat in every cycle
    // from sof to eof, held until ready, and sof on the first beat only
    reg in_open_reg;
    reg in_wait_reg;
    reg in_sof_held_reg;
    reg in_eof_held_reg;

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            in_open_reg <= 1'b0;
            in_wait_reg <= 1'b0;
        end else begin
            if (in_take) begin
                in_open_reg <= !s_eof;
            end
            in_wait_reg <= s_valid && !s_ready;
        end
        in_sof_held_reg <= s_sof;
        in_eof_held_reg <= s_eof;
    end

    always @(*) begin
        // Power up with the output idle, as the harness flags are
        if (!started_reg) begin
            assume (!rst_n);
            assume (!dut.phy_open_reg && !dut.abort_reg && !m_phy_tx_valid);
        end
        if (in_open_reg || in_wait_reg) begin
            assume (s_valid);
        end
        if (in_wait_reg) begin
            assume (s_sof == in_sof_held_reg);
            assume (s_eof == in_eof_held_reg);
        end
        if (s_valid) begin
            assume (s_sof == !in_open_reg);
        end
    end

    // Note an eof taken, which the next cycle must follow with an idle cycle
    reg eof_taken_reg = 1'b0;

    always @(posedge clk) begin
        eof_taken_reg <= out_take && m_phy_tx_eof;
    end

    // Follow the PHY TX frame and the close after a reset, which lasts while a beat waits on
    // the output or the frame is open, until its eof is taken. Both resets close the frame,
    // so neither clears these flags.
    reg  phy_open_reg = 1'b0;
    reg  abort_reg = 1'b0;
    wire open_after = out_take ? (!m_phy_tx_eof && (m_phy_tx_sof || phy_open_reg)) : phy_open_reg;
    wire out_wait = m_phy_tx_valid && !m_phy_tx_ready;
    wire out_beat = out_take && !abort_reg;

    always @(posedge clk) begin
        phy_open_reg <= open_after;
        abort_reg    <= (port_rst || !rst_n || abort_reg) && (open_after || out_wait);
    end

    // Count the beats in flight, and the beats of the open MAC TX frame and
    // of the open PHY TX frame. Frame lengths are compared modulo 2^16 beats.
    localparam LINE_DEPTH = (NUM_PORTS <= 4) ? 18 : NUM_PORTS + 14;
    localparam OUT_STAGE = LINE_DEPTH - 1;

    reg [ 5:0] flight_reg;
    reg [15:0] in_beats_reg;
    reg [15:0] out_beats_reg;

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            flight_reg    <= 6'd0;
            in_beats_reg  <= 16'd0;
            out_beats_reg <= 16'd0;
        end else begin
            flight_reg <= flight_reg + {5'd0, in_take} - {5'd0, out_beat};
            if (in_take) begin
                in_beats_reg <= s_eof ? 16'd0 : in_beats_reg + 16'd1;
            end
            if (out_beat) begin
                out_beats_reg <= m_phy_tx_eof ? 16'd0 : out_beats_reg + 16'd1;
            end
        end
    end

    // Keep the lengths of the MAC TX frames that ended but have not left
    reg [ 1:0] ended_reg;
    reg [47:0] length_reg;
    wire       out_end = out_beat && m_phy_tx_eof;
    wire       in_end = in_take && s_eof;

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            ended_reg <= 2'd0;
        end else begin
            ended_reg <= ended_reg + {1'b0, in_end} - {1'b0, out_end};
            if (out_end) begin
                length_reg <= {16'd0, length_reg[47:16]};
            end
            if (in_end) begin
                length_reg[(ended_reg-{1'b0, out_end})*16+:16] <= in_beats_reg + 16'd1;
            end
        end
    end

    // Follow one chosen beat from MAC TX to PHY TX
    reg       tracking_reg;
    reg [5:0] ahead_reg;
    reg       track_sof_reg;
    reg       track_eof_reg;

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            tracking_reg <= 1'b0;
        end else if (!tracking_reg) begin
            if (in_take && mark) begin
                tracking_reg  <= 1'b1;
                ahead_reg     <= flight_reg - {5'd0, out_beat};
                track_sof_reg <= s_sof;
                track_eof_reg <= s_eof;
            end
        end else if (out_beat) begin
            if (ahead_reg == 6'd0) begin
                tracking_reg <= 1'b0;
            end else begin
                ahead_reg <= ahead_reg - 6'd1;
            end
        end
    end

    // Split the beats in the line at their eof beats, oldest frame first,
    // and find the chosen beat
    reg [LINE_DEPTH-1:0] beat;
    reg [           5:0] line_beats;
    reg [           5:0] segment    [0:3];
    reg [           1:0] seg;
    reg [           5:0] line_ends;
    reg [           5:0] plan_ends;
    reg                  track_found;
    reg                  track_sof;
    reg                  track_eof;
    integer              i;

    always @(*) begin
        line_beats  = 6'd0;
        seg         = 2'd0;
        line_ends   = 6'd0;
        plan_ends   = 6'd0;
        track_found = 1'b0;
        track_sof   = 1'b0;
        track_eof   = 1'b0;
        for (i = 0; i < 4; i = i + 1) begin
            segment[i] = 6'd0;
        end
        for (i = OUT_STAGE; i >= 0; i = i - 1) begin
            beat[i] = dut.line_valid_reg[i] && !((i == OUT_STAGE) && abort_reg);
            if (beat[i]) begin
                if (line_beats == ahead_reg) begin
                    track_found = 1'b1;
                    track_sof   = dut.line_sof_reg[i];
                    track_eof   = dut.line_eof_reg[i];
                end
                line_beats   = line_beats + 6'd1;
                segment[seg] = segment[seg] + 6'd1;
                if (dut.line_eof_reg[i]) begin
                    line_ends = line_ends + 6'd1;
                    if (i != OUT_STAGE) begin
                        plan_ends = plan_ends + 6'd1;
                    end
                    if (seg != 2'd3) begin
                        seg = seg + 2'd1;
                    end
                end
            end
        end
    end

    wire [15:0] length0 = length_reg[15:0];
    wire [15:0] length1 = length_reg[31:16];
    wire [15:0] length2 = length_reg[47:32];

    // Check the PHY TX framing: no idle cycle inside a frame, sof exactly
    // on its first beat, every frame as long as it came in, and the close
    // after a reset
    always @(*) begin
        if (checking) begin
            assert (!phy_open_reg || m_phy_tx_valid);
            assert (!m_phy_tx_valid || (m_phy_tx_sof == !phy_open_reg));
            if (out_end) begin
                assert ((ended_reg != 2'd0) && (out_beats_reg + 16'd1 == length0));
            end
            if (abort_reg) begin
                assert (m_phy_tx_valid);
                assert (phy_open_reg ? (m_phy_tx_eof && m_phy_tx_err) : m_phy_tx_sof);
            end
            if (eof_taken_reg) begin
                assert (!m_phy_tx_valid);
            end

            // Every beat leaves in order with its own sof and eof
            assert (flight_reg == line_beats);
            assert (flight_reg <= LINE_DEPTH);
            assert (!tracking_reg || (ahead_reg < flight_reg));
            if (tracking_reg && out_beat && (ahead_reg == 6'd0)) begin
                assert ((m_phy_tx_sof == track_sof_reg) && (m_phy_tx_eof == track_eof_reg));
            end

            // Line state against the interface, to make the proof inductive
            assert (dut.in_frame_reg == in_open_reg);
            assert (dut.phy_open_reg == (phy_open_reg && !abort_reg));
            assert (dut.abort_reg == abort_reg);
            if (abort_reg) begin
                assert (!in_open_reg && (line_beats == 6'd0));
            end
            assert ({4'd0, dut.plan_count_reg} == {5'd0, in_open_reg} + plan_ends);
            assert (dut.plan_count_reg <= 2'd2);
            assert ({4'd0, ended_reg} == line_ends);
            assert (in_open_reg == (beat[0] && !dut.line_eof_reg[0]));
            for (i = 1; i <= OUT_STAGE; i = i + 1) begin
                if (beat[i] && !dut.line_eof_reg[i]) begin
                    assert (beat[i-1] && !dut.line_sof_reg[i-1]);
                end
                if (beat[i-1] && !dut.line_sof_reg[i-1]) begin
                    assert (beat[i] && !dut.line_eof_reg[i]);
                end
                if (beat[i] && dut.line_eof_reg[i]) begin
                    assert (!beat[i-1]);
                end
            end
            if (beat[OUT_STAGE]) begin
                assert (dut.line_sof_reg[OUT_STAGE] == !phy_open_reg);
            end
            if (tracking_reg) begin
                assert (track_found && (track_sof == track_sof_reg) && (track_eof == track_eof_reg));
            end

            // Beats of each frame between MAC TX and PHY TX
            if (in_end && !out_end) begin
                assert (ended_reg != 2'd3);
            end
            case (ended_reg)
                2'd0: begin
                    assert (out_beats_reg + {10'd0, segment[0]} == in_beats_reg);
                    assert (segment[1] == 6'd0);
                end
                2'd1: begin
                    assert (out_beats_reg + {10'd0, segment[0]} == length0);
                    assert ({10'd0, segment[1]} == in_beats_reg);
                    assert (segment[2] == 6'd0);
                end
                2'd2: begin
                    assert (out_beats_reg + {10'd0, segment[0]} == length0);
                    assert ({10'd0, segment[1]} == length1);
                    assert ({10'd0, segment[2]} == in_beats_reg);
                    assert (segment[3] == 6'd0);
                end
                default: begin
                    assert (out_beats_reg + {10'd0, segment[0]} == length0);
                    assert ({10'd0, segment[1]} == length1);
                    assert ({10'd0, segment[2]} == length2);
                    assert ({10'd0, segment[3]} == in_beats_reg);
                end
            endcase
        end
    end

endmodule
