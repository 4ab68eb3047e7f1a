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
    input wire [`ATW_ARITH_TAG_W-1:0] mul_rsp_tag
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

    wire checking = started_reg && rst_n;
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
        if (!started_reg) begin
            assume (!rst_n);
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

    // Follow the PHY TX frame
    reg phy_open_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            phy_open_reg <= 1'b0;
        end else if (out_take) begin
            phy_open_reg <= !m_phy_tx_eof;
        end
    end

    // Check the PHY TX framing: no idle cycle inside a frame, sof exactly
    // on its first beat
    always @(*) begin
        if (checking) begin
            assert (!phy_open_reg || m_phy_tx_valid);
            assert (!m_phy_tx_valid || (m_phy_tx_sof == !phy_open_reg));
        end
    end

endmodule
