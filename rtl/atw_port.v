// Atwater-PTP port

`include "atw_defs.vh"

module atw_port #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4,
    parameter FIFO_DEPTH  = 16
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [             `ATW_PORT_W-1:0] port_index,
    input wire                                port_rst,
    input wire [            `ATW_EPOCH_W-1:0] port_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,

    // Configuration
    input wire [ `ATW_CLKID_W-1:0] cfg_clock_id,
    input wire [  NUM_DOMAINS-1:0] cfg_dom_enable,
    input wire [NUM_DOMAINS*8-1:0] cfg_dom_number,
    input wire [NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    input wire [NUM_DOMAINS*8-1:0] cfg_dom_minor_sdo,

    // Register bus
    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    input wire port_speed,

    // PHY RX
    input wire                    s_phy_rx_valid,
    input wire [ `ATW_BEAT_W-1:0] s_phy_rx_data,
    input wire                    s_phy_rx_sof,
    input wire                    s_phy_rx_eof,
    input wire                    s_phy_rx_odd,
    input wire                    s_phy_rx_err,
    input wire [`ATW_PHASE_W-1:0] s_phy_rx_phase,

    // MAC RX
    output wire                   m_mac_rx_valid,
    output wire [`ATW_BEAT_W-1:0] m_mac_rx_data,
    output wire                   m_mac_rx_sof,
    output wire                   m_mac_rx_eof,
    output wire                   m_mac_rx_odd,
    output wire                   m_mac_rx_err,
    output wire [  `ATW_TS_W-1:0] m_mac_rx_ts,

    // MAC TX
    input  wire                   s_mac_tx_valid,
    input  wire [`ATW_BEAT_W-1:0] s_mac_tx_data,
    input  wire                   s_mac_tx_sof,
    input  wire                   s_mac_tx_eof,
    input  wire                   s_mac_tx_odd,
    input  wire                   s_mac_tx_err,
    output wire                   s_mac_tx_ready,
    input  wire                   s_mac_tx_transit,
    input  wire [  `ATW_TS_W-1:0] s_mac_tx_ts,
    input  wire [`ATW_PORT_W-1:0] s_mac_tx_in_port,
    input  wire                   s_mac_tx_sw_req,
    input  wire [           15:0] s_mac_tx_sw_tag,

    // PHY TX
    output wire                    m_phy_tx_valid,
    output wire [ `ATW_BEAT_W-1:0] m_phy_tx_data,
    output wire                    m_phy_tx_sof,
    output wire                    m_phy_tx_eof,
    output wire                    m_phy_tx_odd,
    output wire                    m_phy_tx_err,
    input  wire                    m_phy_tx_ready,
    input  wire                    m_phy_tx_phase_valid,
    input  wire [`ATW_PHASE_W-1:0] m_phy_tx_phase,

    // Clock broadcast
    input wire [             `ATW_TIME_W-1:0] local_time,
    input wire [ NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input wire [             NUM_DOMAINS-1:0] dom_stepped,
    input wire [             NUM_DOMAINS-1:0] dom_rst_rise,

    // Descriptors to the engines
    output wire [`ATW_NUM_CLASSES-1:0] desc_valid,
    input  wire [`ATW_NUM_CLASSES-1:0] desc_req,
    output wire [`ATW_NUM_CLASSES-1:0] desc_grant,
    output wire [`ATW_NUM_CLASSES-1:0] desc_word_valid,
    output wire [`ATW_DESC_WORD_W-1:0] desc_word_data,
    output wire                        desc_word_last,
    output wire                        desc_word_drop,

    // TX requests from the engines
    input  wire [               `ATW_NUM_TXQ-1:0] txq_valid,
    input  wire [  `ATW_NUM_TXQ*`ATW_TXREQ_W-1:0] txq_data,
    output wire [               `ATW_NUM_TXQ-1:0] txq_ready,
    input  wire [           `ATW_NUM_ENGINES-1:0] body_valid,
    input  wire [`ATW_NUM_ENGINES*`ATW_BWR_W-1:0] body_data,
    output wire [           `ATW_NUM_ENGINES-1:0] body_ready,

    // Two-step records to the engines
    output wire [`ATW_NUM_ENGINES-1:0] rec_valid,
    output wire [      `ATW_REC_W-1:0] rec_data,
    input  wire [`ATW_NUM_ENGINES-1:0] rec_ready,

    // PathTrace store, receive side
    output wire                         tr_alloc_req,
    input  wire                         tr_alloc_grant,
    input  wire [`ATW_TRACE_SLOT_W-1:0] tr_alloc_slot,
    output wire                         tr_wr_valid,
    output wire [`ATW_TRACE_SLOT_W-1:0] tr_wr_slot,
    output wire [                  5:0] tr_wr_index,
    output wire [                 63:0] tr_wr_data,
    output wire                         tr_done_valid,
    output wire [`ATW_TRACE_SLOT_W-1:0] tr_done_slot,
    output wire                         tr_done_keep,

    // PathTrace store, transmit side
    output wire                         tr_rd_valid,
    input  wire                         tr_rd_ready,
    output wire [      `ATW_PORT_W-1:0] tr_rd_port,
    output wire [`ATW_TRACE_SLOT_W-1:0] tr_rd_slot,
    output wire [                  5:0] tr_rd_index,
    input  wire                         tr_rsp_valid,
    input  wire [                 63:0] tr_rsp_data,
    output wire                         tr_hold_valid,
    output wire [      `ATW_PORT_W-1:0] tr_hold_port,
    output wire [`ATW_TRACE_SLOT_W-1:0] tr_hold_slot,
    output wire                         tr_hold_set,

    // Link delays of every port, for peer-to-peer transit correction
    input wire [NUM_PORTS*`ATW_IVL_W-1:0] link_delay,

    // Rate offset of every domain, for transit residence
    input wire [NUM_DOMAINS*`ATW_RATE_W-1:0] dom_rate_ratio,

    // Multiplier client of the editor
    output wire                        mul_req_valid,
    input  wire                        mul_req_ready,
    output wire [    `ATW_MUL_A_W-1:0] mul_req_a,
    output wire [    `ATW_MUL_B_W-1:0] mul_req_b,
    output wire [`ATW_ARITH_TAG_W-1:0] mul_req_tag,
    input  wire                        mul_rsp_valid,
    input  wire [    `ATW_MUL_P_W-1:0] mul_rsp_product,
    input  wire [`ATW_ARITH_TAG_W-1:0] mul_rsp_tag,

    output wire [`ATW_IRQ_W-1:0] irq_event
);

    // Take the port resets and epochs through a register, so that no path of the unit starts at them
    reg                    port_rst_reg;
    reg [`ATW_EPOCH_W-1:0] port_epoch_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            port_rst_reg   <= 1'b1;
            port_epoch_reg <= {`ATW_EPOCH_W{1'b0}};
        end else begin
            port_rst_reg   <= port_rst;
            port_epoch_reg <= port_epoch;
        end
    end

    // Register responses of the four units
    wire [`ATW_REG_DATA_W-1:0] rx_rdata;
    wire [`ATW_REG_DATA_W-1:0] tsu_rdata;
    wire [`ATW_REG_DATA_W-1:0] tx_rdata;
    wire [`ATW_REG_DATA_W-1:0] edit_rdata;
    wire                       rx_hit;
    wire                       tsu_hit;
    wire                       tx_hit;
    wire                       edit_hit;
    wire [     `ATW_IRQ_W-1:0] rx_irq;
    wire [     `ATW_IRQ_W-1:0] tsu_irq;

    // Parser to TSU, ingress
    wire                       rx_meta_valid;
    wire [                3:0] rx_meta_type;
    wire [     `ATW_DOM_W-1:0] rx_meta_dom;
    wire                       rx_ts_valid;
    wire [      `ATW_TS_W-1:0] rx_ts_local;
    wire [      `ATW_TS_W-1:0] rx_ts_dom;
    wire [   `ATW_EPOCH_W-1:0] rx_ts_step_epoch;
    wire [      `ATW_TS_W-1:0] rx_sof_ts;

    // Builder to editor
    wire                       bld_valid;
    wire [    `ATW_BEAT_W-1:0] bld_data;
    wire                       bld_sof;
    wire                       bld_eof;
    wire                       bld_odd;
    wire                       bld_err;
    wire                       bld_ready;
    wire                       bld_local;
    wire [   `ATW_TXREQ_W-1:0] bld_req;
    wire                       bld_transit;
    wire [      `ATW_TS_W-1:0] bld_ts;
    wire [    `ATW_PORT_W-1:0] bld_in_port;
    wire                       bld_sw_req;
    wire [               15:0] bld_sw_tag;

    // Editor to TSU, egress
    wire                       tx_sof;
    wire [  `ATW_HANDLE_W-1:0] tx_handle;
    wire [               15:0] tx_seq;
    wire [     `ATW_DOM_W-1:0] tx_dom;
    wire [   `ATW_EPOCH_W-1:0] tx_dom_epoch;
    wire                       tx_rec_req;
    wire                       tx_sw_req;
    wire [               15:0] tx_sw_tag;
    wire                       tx_ts_valid;
    wire [      `ATW_TS_W-1:0] tx_ts_local;
    wire [      `ATW_TS_W-1:0] tx_ts_dom;

    assign reg_rdata = rx_rdata | tsu_rdata | tx_rdata | edit_rdata;
    assign reg_hit   = rx_hit | tsu_hit | tx_hit | edit_hit;
    assign irq_event = rx_irq | tsu_irq;

    atw_port_rx #(
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_rx (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_index       (port_index),
        .port_rst         (port_rst_reg),
        .port_epoch       (port_epoch_reg),
        .dom_epoch        (dom_epoch),
        .dom_step_epoch   (dom_step_epoch),
        .dom_stepped      (dom_stepped),
        .dom_rst_rise     (dom_rst_rise),
        .cfg_clock_id     (cfg_clock_id),
        .cfg_dom_enable   (cfg_dom_enable),
        .cfg_dom_number   (cfg_dom_number),
        .cfg_dom_major_sdo(cfg_dom_major_sdo),
        .cfg_dom_minor_sdo(cfg_dom_minor_sdo),
        .reg_valid        (reg_valid),
        .reg_write        (reg_write),
        .reg_addr         (reg_addr),
        .reg_wdata        (reg_wdata),
        .reg_rdata        (rx_rdata),
        .reg_hit          (rx_hit),
        .s_phy_rx_valid   (s_phy_rx_valid),
        .s_phy_rx_data    (s_phy_rx_data),
        .s_phy_rx_sof     (s_phy_rx_sof),
        .s_phy_rx_eof     (s_phy_rx_eof),
        .s_phy_rx_odd     (s_phy_rx_odd),
        .s_phy_rx_err     (s_phy_rx_err),
        .m_mac_rx_valid   (m_mac_rx_valid),
        .m_mac_rx_data    (m_mac_rx_data),
        .m_mac_rx_sof     (m_mac_rx_sof),
        .m_mac_rx_eof     (m_mac_rx_eof),
        .m_mac_rx_odd     (m_mac_rx_odd),
        .m_mac_rx_err     (m_mac_rx_err),
        .m_mac_rx_ts      (m_mac_rx_ts),
        .meta_valid       (rx_meta_valid),
        .meta_type        (rx_meta_type),
        .meta_dom         (rx_meta_dom),
        .ts_valid         (rx_ts_valid),
        .ts_local         (rx_ts_local),
        .ts_dom           (rx_ts_dom),
        .ts_step_epoch    (rx_ts_step_epoch),
        .sof_ts           (rx_sof_ts),
        .desc_valid       (desc_valid),
        .desc_req         (desc_req),
        .desc_grant       (desc_grant),
        .desc_word_valid  (desc_word_valid),
        .desc_word_data   (desc_word_data),
        .desc_word_last   (desc_word_last),
        .desc_word_drop   (desc_word_drop),
        .tr_alloc_req     (tr_alloc_req),
        .tr_alloc_grant   (tr_alloc_grant),
        .tr_alloc_slot    (tr_alloc_slot),
        .tr_wr_valid      (tr_wr_valid),
        .tr_wr_slot       (tr_wr_slot),
        .tr_wr_index      (tr_wr_index),
        .tr_wr_data       (tr_wr_data),
        .tr_done_valid    (tr_done_valid),
        .tr_done_slot     (tr_done_slot),
        .tr_done_keep     (tr_done_keep),
        .irq_event        (rx_irq)
    );

    atw_tsu #(
        .NUM_DOMAINS(NUM_DOMAINS),
        .FIFO_DEPTH (FIFO_DEPTH)
    ) u_tsu (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_index      (port_index),
        .port_rst        (port_rst_reg),
        .port_epoch      (port_epoch_reg),
        .reg_valid       (reg_valid),
        .reg_write       (reg_write),
        .reg_addr        (reg_addr),
        .reg_wdata       (reg_wdata),
        .reg_rdata       (tsu_rdata),
        .reg_hit         (tsu_hit),
        .port_speed      (port_speed),
        .local_time      (local_time),
        .dom_time        (dom_time),
        .dom_step_epoch  (dom_step_epoch),
        .rx_sof          (s_phy_rx_valid & s_phy_rx_sof),
        .rx_phase        (s_phy_rx_phase),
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
        .tx_phase_valid  (m_phy_tx_phase_valid),
        .tx_phase        (m_phy_tx_phase),
        .tx_eof          (m_phy_tx_valid & m_phy_tx_ready & m_phy_tx_eof),
        .tx_err          (m_phy_tx_err),
        .tx_ts_valid     (tx_ts_valid),
        .tx_ts_local     (tx_ts_local),
        .tx_ts_dom       (tx_ts_dom),
        .rec_valid       (rec_valid),
        .rec_data        (rec_data),
        .rec_ready       (rec_ready),
        .irq_event       (tsu_irq)
    );

    atw_port_tx #(
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_tx (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_index      (port_index),
        .port_rst        (port_rst_reg),
        .port_epoch      (port_epoch_reg),
        .cfg_clock_id    (cfg_clock_id),
        .reg_valid       (reg_valid),
        .reg_write       (reg_write),
        .reg_addr        (reg_addr),
        .reg_wdata       (reg_wdata),
        .reg_rdata       (tx_rdata),
        .reg_hit         (tx_hit),
        .txq_valid       (txq_valid),
        .txq_data        (txq_data),
        .txq_ready       (txq_ready),
        .s_body_valid    (body_valid),
        .s_body_data     (body_data),
        .s_body_ready    (body_ready),
        .s_mac_tx_valid  (s_mac_tx_valid),
        .s_mac_tx_data   (s_mac_tx_data),
        .s_mac_tx_sof    (s_mac_tx_sof),
        .s_mac_tx_eof    (s_mac_tx_eof),
        .s_mac_tx_odd    (s_mac_tx_odd),
        .s_mac_tx_err    (s_mac_tx_err),
        .s_mac_tx_ready  (s_mac_tx_ready),
        .s_mac_tx_transit(s_mac_tx_transit),
        .s_mac_tx_ts     (s_mac_tx_ts),
        .s_mac_tx_in_port(s_mac_tx_in_port),
        .s_mac_tx_sw_req (s_mac_tx_sw_req),
        .s_mac_tx_sw_tag (s_mac_tx_sw_tag),
        .tr_rd_valid     (tr_rd_valid),
        .tr_rd_ready     (tr_rd_ready),
        .tr_rd_port      (tr_rd_port),
        .tr_rd_slot      (tr_rd_slot),
        .tr_rd_index     (tr_rd_index),
        .tr_rsp_valid    (tr_rsp_valid),
        .tr_rsp_data     (tr_rsp_data),
        .tr_hold_valid   (tr_hold_valid),
        .tr_hold_port    (tr_hold_port),
        .tr_hold_slot    (tr_hold_slot),
        .tr_hold_set     (tr_hold_set),
        .m_valid         (bld_valid),
        .m_data          (bld_data),
        .m_sof           (bld_sof),
        .m_eof           (bld_eof),
        .m_odd           (bld_odd),
        .m_err           (bld_err),
        .m_ready         (bld_ready),
        .m_local         (bld_local),
        .m_req           (bld_req),
        .m_transit       (bld_transit),
        .m_ts            (bld_ts),
        .m_in_port       (bld_in_port),
        .m_sw_req        (bld_sw_req),
        .m_sw_tag        (bld_sw_tag)
    );

    atw_edit #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_edit (
        .clk                 (clk),
        .rst_n               (rst_n),
        .port_index          (port_index),
        .port_rst            (port_rst_reg),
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
        .reg_rdata           (edit_rdata),
        .reg_hit             (edit_hit),
        .s_valid             (bld_valid),
        .s_data              (bld_data),
        .s_sof               (bld_sof),
        .s_eof               (bld_eof),
        .s_odd               (bld_odd),
        .s_err               (bld_err),
        .s_ready             (bld_ready),
        .s_local             (bld_local),
        .s_req               (bld_req),
        .s_transit           (bld_transit),
        .s_ts                (bld_ts),
        .s_in_port           (bld_in_port),
        .s_sw_req            (bld_sw_req),
        .s_sw_tag            (bld_sw_tag),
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

endmodule
