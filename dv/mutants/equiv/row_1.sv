// Port ingress miter for mutant row 1

`include "atw_defs.vh"

module equiv_row_1 #(
    parameter NUM_DOMAINS = 2
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [             `ATW_PORT_W-1:0] port_index,
    input wire                                port_rst,
    input wire [            `ATW_EPOCH_W-1:0] port_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input wire [             NUM_DOMAINS-1:0] dom_stepped,
    input wire [             NUM_DOMAINS-1:0] dom_rst_rise,

    input wire [       `ATW_CLKID_W-1:0] cfg_clock_id,
    input wire [        NUM_DOMAINS-1:0] cfg_dom_enable,
    input wire [      NUM_DOMAINS*8-1:0] cfg_dom_number,
    input wire [      NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    input wire [      NUM_DOMAINS*8-1:0] cfg_dom_minor_sdo,
    input wire                           reg_valid,
    input wire                           reg_write,
    input wire [    `ATW_REG_ADDR_W-1:0] reg_addr,
    input wire [    `ATW_REG_DATA_W-1:0] reg_wdata,
    input wire                           s_phy_rx_valid,
    input wire [        `ATW_BEAT_W-1:0] s_phy_rx_data,
    input wire                           s_phy_rx_sof,
    input wire                           s_phy_rx_eof,
    input wire                           s_phy_rx_odd,
    input wire                           s_phy_rx_err,
    input wire                           ts_valid,
    input wire [          `ATW_TS_W-1:0] ts_local,
    input wire [          `ATW_TS_W-1:0] ts_dom,
    input wire [       `ATW_EPOCH_W-1:0] ts_step_epoch,
    input wire [          `ATW_TS_W-1:0] sof_ts,
    input wire [   `ATW_NUM_CLASSES-1:0] desc_req,
    input wire                           tr_alloc_grant,
    input wire [`ATW_TRACE_SLOT_W-1:0]   tr_alloc_slot
);

    // Outputs of both copies, gold first
    wire [      2*`ATW_REG_DATA_W-1:0] reg_rdata;
    wire [                        1:0] reg_hit;
    wire [                        1:0] m_mac_rx_valid;
    wire [          2*`ATW_BEAT_W-1:0] m_mac_rx_data;
    wire [                        1:0] m_mac_rx_sof;
    wire [                        1:0] m_mac_rx_eof;
    wire [                        1:0] m_mac_rx_odd;
    wire [                        1:0] m_mac_rx_err;
    wire [            2*`ATW_TS_W-1:0] m_mac_rx_ts;
    wire [                        1:0] meta_valid;
    wire [                        7:0] meta_type;
    wire [           2*`ATW_DOM_W-1:0] meta_dom;
    wire [     2*`ATW_NUM_CLASSES-1:0] desc_valid;
    wire [     2*`ATW_NUM_CLASSES-1:0] desc_grant;
    wire [     2*`ATW_NUM_CLASSES-1:0] desc_word_valid;
    wire [     2*`ATW_DESC_WORD_W-1:0] desc_word_data;
    wire [                        1:0] desc_word_last;
    wire [                        1:0] desc_word_drop;
    wire [                        1:0] tr_alloc_req;
    wire [                        1:0] tr_wr_valid;
    wire [   2*`ATW_TRACE_SLOT_W-1:0] tr_wr_slot;
    wire [                       11:0] tr_wr_index;
    wire [                      127:0] tr_wr_data;
    wire [                        1:0] tr_done_valid;
    wire [   2*`ATW_TRACE_SLOT_W-1:0] tr_done_slot;
    wire [                        1:0] tr_done_keep;
    wire [           2*`ATW_IRQ_W-1:0] irq_event;

    atw_port_rx #(
        .NUM_DOMAINS(NUM_DOMAINS)
    ) gold (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_index       (port_index),
        .port_rst         (port_rst),
        .port_epoch       (port_epoch),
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
        .reg_rdata        (reg_rdata[0+:`ATW_REG_DATA_W]),
        .reg_hit          (reg_hit[0]),
        .s_phy_rx_valid   (s_phy_rx_valid),
        .s_phy_rx_data    (s_phy_rx_data),
        .s_phy_rx_sof     (s_phy_rx_sof),
        .s_phy_rx_eof     (s_phy_rx_eof),
        .s_phy_rx_odd     (s_phy_rx_odd),
        .s_phy_rx_err     (s_phy_rx_err),
        .m_mac_rx_valid   (m_mac_rx_valid[0]),
        .m_mac_rx_data    (m_mac_rx_data[0+:`ATW_BEAT_W]),
        .m_mac_rx_sof     (m_mac_rx_sof[0]),
        .m_mac_rx_eof     (m_mac_rx_eof[0]),
        .m_mac_rx_odd     (m_mac_rx_odd[0]),
        .m_mac_rx_err     (m_mac_rx_err[0]),
        .m_mac_rx_ts      (m_mac_rx_ts[0+:`ATW_TS_W]),
        .meta_valid       (meta_valid[0]),
        .meta_type        (meta_type[0+:4]),
        .meta_dom         (meta_dom[0+:`ATW_DOM_W]),
        .ts_valid         (ts_valid),
        .ts_local         (ts_local),
        .ts_dom           (ts_dom),
        .ts_step_epoch    (ts_step_epoch),
        .sof_ts           (sof_ts),
        .desc_valid       (desc_valid[0+:`ATW_NUM_CLASSES]),
        .desc_req         (desc_req),
        .desc_grant       (desc_grant[0+:`ATW_NUM_CLASSES]),
        .desc_word_valid  (desc_word_valid[0+:`ATW_NUM_CLASSES]),
        .desc_word_data   (desc_word_data[0+:`ATW_DESC_WORD_W]),
        .desc_word_last   (desc_word_last[0]),
        .desc_word_drop   (desc_word_drop[0]),
        .tr_alloc_req     (tr_alloc_req[0]),
        .tr_alloc_grant   (tr_alloc_grant),
        .tr_alloc_slot    (tr_alloc_slot),
        .tr_wr_valid      (tr_wr_valid[0]),
        .tr_wr_slot       (tr_wr_slot[0+:`ATW_TRACE_SLOT_W]),
        .tr_wr_index      (tr_wr_index[0+:6]),
        .tr_wr_data       (tr_wr_data[0+:64]),
        .tr_done_valid    (tr_done_valid[0]),
        .tr_done_slot     (tr_done_slot[0+:`ATW_TRACE_SLOT_W]),
        .tr_done_keep     (tr_done_keep[0]),
        .irq_event        (irq_event[0+:`ATW_IRQ_W])
    );

    atw_port_rx_mutant #(
        .NUM_DOMAINS(NUM_DOMAINS)
    ) gate (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_index       (port_index),
        .port_rst         (port_rst),
        .port_epoch       (port_epoch),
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
        .reg_rdata        (reg_rdata[`ATW_REG_DATA_W+:`ATW_REG_DATA_W]),
        .reg_hit          (reg_hit[1]),
        .s_phy_rx_valid   (s_phy_rx_valid),
        .s_phy_rx_data    (s_phy_rx_data),
        .s_phy_rx_sof     (s_phy_rx_sof),
        .s_phy_rx_eof     (s_phy_rx_eof),
        .s_phy_rx_odd     (s_phy_rx_odd),
        .s_phy_rx_err     (s_phy_rx_err),
        .m_mac_rx_valid   (m_mac_rx_valid[1]),
        .m_mac_rx_data    (m_mac_rx_data[`ATW_BEAT_W+:`ATW_BEAT_W]),
        .m_mac_rx_sof     (m_mac_rx_sof[1]),
        .m_mac_rx_eof     (m_mac_rx_eof[1]),
        .m_mac_rx_odd     (m_mac_rx_odd[1]),
        .m_mac_rx_err     (m_mac_rx_err[1]),
        .m_mac_rx_ts      (m_mac_rx_ts[`ATW_TS_W+:`ATW_TS_W]),
        .meta_valid       (meta_valid[1]),
        .meta_type        (meta_type[4+:4]),
        .meta_dom         (meta_dom[`ATW_DOM_W+:`ATW_DOM_W]),
        .ts_valid         (ts_valid),
        .ts_local         (ts_local),
        .ts_dom           (ts_dom),
        .ts_step_epoch    (ts_step_epoch),
        .sof_ts           (sof_ts),
        .desc_valid       (desc_valid[`ATW_NUM_CLASSES+:`ATW_NUM_CLASSES]),
        .desc_req         (desc_req),
        .desc_grant       (desc_grant[`ATW_NUM_CLASSES+:`ATW_NUM_CLASSES]),
        .desc_word_valid  (desc_word_valid[`ATW_NUM_CLASSES+:`ATW_NUM_CLASSES]),
        .desc_word_data   (desc_word_data[`ATW_DESC_WORD_W+:`ATW_DESC_WORD_W]),
        .desc_word_last   (desc_word_last[1]),
        .desc_word_drop   (desc_word_drop[1]),
        .tr_alloc_req     (tr_alloc_req[1]),
        .tr_alloc_grant   (tr_alloc_grant),
        .tr_alloc_slot    (tr_alloc_slot),
        .tr_wr_valid      (tr_wr_valid[1]),
        .tr_wr_slot       (tr_wr_slot[`ATW_TRACE_SLOT_W+:`ATW_TRACE_SLOT_W]),
        .tr_wr_index      (tr_wr_index[6+:6]),
        .tr_wr_data       (tr_wr_data[64+:64]),
        .tr_done_valid    (tr_done_valid[1]),
        .tr_done_slot     (tr_done_slot[`ATW_TRACE_SLOT_W+:`ATW_TRACE_SLOT_W]),
        .tr_done_keep     (tr_done_keep[1]),
        .irq_event        (irq_event[`ATW_IRQ_W+:`ATW_IRQ_W])
    );

    // Start both copies in the same state, in reset
    reg start = 1'b1;
    always @(posedge clk) begin
        start <= 1'b0;
    end
    always @(*) begin
        if (start) begin
            assume (!rst_n);
        end
    end

    // Registers that the fault reaches
    // unequal: mac_ts_reg
`include "state_equal.svh"

    // Every output alike, the MAC RX timestamp only with a valid sof
    always @(*) begin
        if (!start) begin
            assert (reg_rdata[0+:`ATW_REG_DATA_W] == reg_rdata[`ATW_REG_DATA_W+:`ATW_REG_DATA_W]);
            assert (reg_hit[0] == reg_hit[1]);
            assert (m_mac_rx_valid[0] == m_mac_rx_valid[1]);
            assert (m_mac_rx_data[0+:`ATW_BEAT_W] == m_mac_rx_data[`ATW_BEAT_W+:`ATW_BEAT_W]);
            assert (m_mac_rx_sof[0] == m_mac_rx_sof[1]);
            assert (m_mac_rx_eof[0] == m_mac_rx_eof[1]);
            assert (m_mac_rx_odd[0] == m_mac_rx_odd[1]);
            assert (m_mac_rx_err[0] == m_mac_rx_err[1]);
            assert (!(m_mac_rx_valid[0] && m_mac_rx_sof[0])
                    || (m_mac_rx_ts[0+:`ATW_TS_W] == m_mac_rx_ts[`ATW_TS_W+:`ATW_TS_W]));
            assert (meta_valid[0] == meta_valid[1]);
            assert (meta_type[0+:4] == meta_type[4+:4]);
            assert (meta_dom[0+:`ATW_DOM_W] == meta_dom[`ATW_DOM_W+:`ATW_DOM_W]);
            assert (desc_valid[0+:`ATW_NUM_CLASSES] == desc_valid[`ATW_NUM_CLASSES+:`ATW_NUM_CLASSES]);
            assert (desc_grant[0+:`ATW_NUM_CLASSES] == desc_grant[`ATW_NUM_CLASSES+:`ATW_NUM_CLASSES]);
            assert (desc_word_valid[0+:`ATW_NUM_CLASSES]
                    == desc_word_valid[`ATW_NUM_CLASSES+:`ATW_NUM_CLASSES]);
            assert (desc_word_data[0+:`ATW_DESC_WORD_W] == desc_word_data[`ATW_DESC_WORD_W+:`ATW_DESC_WORD_W]);
            assert (desc_word_last[0] == desc_word_last[1]);
            assert (desc_word_drop[0] == desc_word_drop[1]);
            assert (tr_alloc_req[0] == tr_alloc_req[1]);
            assert (tr_wr_valid[0] == tr_wr_valid[1]);
            assert (tr_wr_slot[0+:`ATW_TRACE_SLOT_W] == tr_wr_slot[`ATW_TRACE_SLOT_W+:`ATW_TRACE_SLOT_W]);
            assert (tr_wr_index[0+:6] == tr_wr_index[6+:6]);
            assert (tr_wr_data[0+:64] == tr_wr_data[64+:64]);
            assert (tr_done_valid[0] == tr_done_valid[1]);
            assert (tr_done_slot[0+:`ATW_TRACE_SLOT_W] == tr_done_slot[`ATW_TRACE_SLOT_W+:`ATW_TRACE_SLOT_W]);
            assert (tr_done_keep[0] == tr_done_keep[1]);
            assert (irq_event[0+:`ATW_IRQ_W] == irq_event[`ATW_IRQ_W+:`ATW_IRQ_W]);
        end
    end

endmodule
