// Timestamping unit record proof harness

`include "atw_defs.vh"

module atw_tsu_fv #(
    parameter NUM_DOMAINS = 2,
    parameter FIFO_DEPTH  = 2,
    parameter SOF_GAP     = 8
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [ `ATW_PORT_W-1:0] port_index,
    input wire                    port_rst,
    input wire [`ATW_EPOCH_W-1:0] port_epoch,

    input wire                       reg_valid,
    input wire                       reg_write,
    input wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input wire [`ATW_REG_DATA_W-1:0] reg_wdata,

    input wire                                port_speed,
    input wire [             `ATW_TIME_W-1:0] local_time,
    input wire [ NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,

    input wire                    rx_sof,
    input wire [`ATW_PHASE_W-1:0] rx_phase,
    input wire                    rx_meta_valid,
    input wire [             3:0] rx_meta_type,
    input wire [  `ATW_DOM_W-1:0] rx_meta_dom,

    input wire                     tx_sof,
    input wire [`ATW_HANDLE_W-1:0] tx_handle,
    input wire [             15:0] tx_seq,
    input wire [   `ATW_DOM_W-1:0] tx_dom,
    input wire [ `ATW_EPOCH_W-1:0] tx_dom_epoch,
    input wire                     tx_rec_req,
    input wire                     tx_sw_req,
    input wire [             15:0] tx_sw_tag,
    input wire                     tx_phase_valid,
    input wire [ `ATW_PHASE_W-1:0] tx_phase,
    input wire                     tx_eof,
    input wire                     tx_err,

    input wire [`ATW_NUM_ENGINES-1:0] rec_ready,
    input wire                        mark
);

    localparam NE = `ATW_NUM_ENGINES;
    localparam HW = `ATW_HANDLE_W;
    localparam EW = `ATW_EPOCH_W;

    wire                       rx_ts_valid;
    wire [      `ATW_TS_W-1:0] rx_ts_local;
    wire [      `ATW_TS_W-1:0] rx_ts_dom;
    wire [           EW-1:0] rx_ts_step_epoch;
    wire [      `ATW_TS_W-1:0] rx_sof_ts;
    wire                       tx_ts_valid;
    wire [      `ATW_TS_W-1:0] tx_ts_local;
    wire [      `ATW_TS_W-1:0] tx_ts_dom;
    wire [             NE-1:0] rec_valid;
    wire [     `ATW_REC_W-1:0] rec_data;
    wire [`ATW_REG_DATA_W-1:0] reg_rdata;
    wire                       reg_hit;
    wire [     `ATW_IRQ_W-1:0] irq_event;

    atw_tsu #(
        .NUM_DOMAINS(NUM_DOMAINS),
        .FIFO_DEPTH (FIFO_DEPTH)
    ) dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_index      (port_index),
        .port_rst        (port_rst),
        .port_epoch      (port_epoch),
        .reg_valid       (reg_valid),
        .reg_write       (reg_write),
        .reg_addr        (reg_addr),
        .reg_wdata       (reg_wdata),
        .reg_rdata       (reg_rdata),
        .reg_hit         (reg_hit),
        .port_speed      (port_speed),
        .local_time      (local_time),
        .dom_time        (dom_time),
        .dom_step_epoch  (dom_step_epoch),
        .rx_sof          (rx_sof),
        .rx_phase        (rx_phase),
        .rx_meta_valid   (rx_meta_valid),
        .rx_meta_type    (rx_meta_type),
        .rx_meta_dom     (rx_meta_dom),
        .rx_ts_valid     (rx_ts_valid),
        .rx_ts_local     (rx_ts_local),
        .rx_ts_dom       (rx_ts_dom),
        .rx_ts_step_epoch(rx_ts_step_epoch),
        .rx_sof_ts       (rx_sof_ts),
        .tx_sof          (tx_sof),
        .tx_handle       (tx_handle),
        .tx_seq          (tx_seq),
        .tx_dom          (tx_dom),
        .tx_dom_epoch    (tx_dom_epoch),
        .tx_rec_req      (tx_rec_req),
        .tx_sw_req       (tx_sw_req),
        .tx_sw_tag       (tx_sw_tag),
        .tx_phase_valid  (tx_phase_valid),
        .tx_phase        (tx_phase),
        .tx_eof          (tx_eof),
        .tx_err          (tx_err),
        .tx_ts_valid     (tx_ts_valid),
        .tx_ts_local     (tx_ts_local),
        .tx_ts_dom       (tx_ts_dom),
        .rec_valid       (rec_valid),
        .rec_data        (rec_data),
        .rec_ready       (rec_ready),
        .irq_event       (irq_event)
    );

    // Start in reset
    reg started_reg = 1'b0;

    always @(posedge clk) begin
        started_reg <= 1'b1;
    end

    wire checking = started_reg && rst_n;

    // Follow the last accepted sof. Cycle 0 is the sof cycle, so the record
    // of the frame is due in cycle 7.
    reg          frame_reg;
    reg [   2:0] age_reg;
    reg [HW-1:0] handle_reg;
    reg [  15:0] seq_reg;
    reg [EW-1:0] dom_epoch_reg;
    reg          rec_req_reg;
    reg          seen_reg;
    reg          cancel_reg;

    wire [2:0] age = tx_sof ? 3'd0 : age_reg;
    wire       seen = tx_sof ? tx_phase_valid : (seen_reg || (tx_phase_valid && (age_reg <= 3'd3)));
    wire       cancel = (tx_sof ? 1'b0 : cancel_reg) || port_rst;

    always @(posedge clk) begin
        if (!rst_n) begin
            frame_reg <= 1'b0;
            age_reg   <= 3'd0;
        end else if (tx_sof || frame_reg) begin
            frame_reg <= tx_sof || (age_reg != 3'd7);
            age_reg   <= age + 3'd1;
            seen_reg  <= seen;
            cancel_reg <= cancel;
            if (tx_sof) begin
                handle_reg    <= tx_handle;
                seq_reg       <= tx_seq;
                dom_epoch_reg <= tx_dom_epoch;
                rec_req_reg   <= tx_rec_req;
            end
        end
    end

    // A frame that asks for a record is built locally and padded to 64
    // bytes, so its eof and the next sof come at least 32 beats later. Only
    // the record's window of 8 cycles is assumed. Any other eof, with or
    // without err, may come in any cycle.
    reg [3:0] quiet_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            quiet_reg <= 4'd0;
        end else if (tx_sof && tx_rec_req) begin
            quiet_reg <= SOF_GAP[3:0] - 4'd1;
        end else if (quiet_reg != 4'd0) begin
            quiet_reg <= quiet_reg - 4'd1;
        end
    end

    always @(*) begin
        if (!started_reg) begin
            assume (!rst_n);
        end
        if (quiet_reg != 4'd0) begin
            assume (!tx_sof && !tx_eof);
        end
        if (tx_sof && tx_rec_req) begin
            assume (!tx_eof);
        end
    end

    // Count the committed records independently
    wire       write = dut.u_rec_store.s_valid && dut.u_rec_store.s_ready;
    wire       push = dut.u_rec_store.s_commit && !port_rst;
    wire       pop = |(rec_valid & rec_ready);
    reg  [3:0] count_reg;

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            count_reg <= 4'd0;
        end else begin
            count_reg <= count_reg + {3'd0, push} - {3'd0, pop};
        end
    end

    // A record is written for a frame that asked for one, saw its phase in
    // time, met no port reset, names an engine and finds room
    wire due = frame_reg && !tx_sof && (age_reg == 3'd7) && rec_req_reg && seen_reg && !cancel &&
               (handle_reg[`ATW_H_ENG] < NE) && (count_reg < FIFO_DEPTH);

    wire [`ATW_REC_W-1:0] record = dut.u_rec_store.s_data;

    // Hold the written record of the frame on the line until its eof, which
    // commits it only without err and outside port reset
    reg          held_reg;
    reg [EW-1:0] held_port_epoch_reg;

    always @(posedge clk) begin
        if (!rst_n || port_rst || tx_sof || tx_eof) begin
            held_reg <= 1'b0;
        end else if (due) begin
            held_reg            <= 1'b1;
            held_port_epoch_reg <= port_epoch;
        end
    end

    wire commit_due = held_reg && tx_eof && !tx_err && !port_rst;

    // Follow one chosen record from its commit to the engine
    reg          tracking_reg;
    reg [   3:0] ahead_reg;
    reg [HW-1:0] track_handle_reg;
    reg [  15:0] track_seq_reg;
    reg [EW-1:0] track_dom_epoch_reg;
    reg [EW-1:0] track_port_epoch_reg;

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            tracking_reg <= 1'b0;
            ahead_reg    <= 4'd0;
        end else if (!tracking_reg) begin
            if (push && mark) begin
                tracking_reg         <= 1'b1;
                ahead_reg            <= count_reg - {3'd0, pop};
                track_handle_reg     <= handle_reg;
                track_seq_reg        <= seq_reg;
                track_dom_epoch_reg  <= dom_epoch_reg;
                track_port_epoch_reg <= held_port_epoch_reg;
            end
        end else if (pop) begin
            if (ahead_reg == 4'd0) begin
                tracking_reg <= 1'b0;
            end else begin
                ahead_reg <= ahead_reg - 4'd1;
            end
        end
    end

    // Check the write and the commit against their frame and the chosen
    // record at the engine
    integer e;

    always @(*) begin
        if (checking) begin
            assert (write == due);
            assert (push == commit_due);
            if (write) begin
                assert (record[`ATW_R_HANDLE] == handle_reg);
                assert (record[`ATW_R_SEQ] == seq_reg);
                assert (record[`ATW_R_DOM_EPOCH] == dom_epoch_reg);
                assert (record[`ATW_R_PORT_EPOCH] == port_epoch);
            end

            assert (count_reg <= FIFO_DEPTH);
            assert (!(|rec_valid) || (count_reg != 4'd0));
            for (e = 0; e < NE; e = e + 1) begin
                if (rec_valid[e]) begin
                    assert (rec_data[`ATW_H_ENG] == e);
                end
            end

            assert (!tracking_reg || (ahead_reg < count_reg));
            if (tracking_reg && pop && (ahead_reg == 4'd0)) begin
                assert (rec_valid == ({{(NE - 1) {1'b0}}, 1'b1} << track_handle_reg[`ATW_H_ENG]));
                assert (rec_data[`ATW_R_HANDLE] == track_handle_reg);
                assert (rec_data[`ATW_R_SEQ] == track_seq_reg);
                assert (rec_data[`ATW_R_DOM_EPOCH] == track_dom_epoch_reg);
                assert (rec_data[`ATW_R_PORT_EPOCH] == track_port_epoch_reg);
            end
        end
    end

endmodule
