// Port egress path checker

`include "atw_defs.vh"

module atw_port_tx_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 port_rst,
    input logic [`ATW_NUM_TXQ-1:0]              txq_valid,
    input logic [`ATW_NUM_TXQ*`ATW_TXREQ_W-1:0] txq_data,
    input logic [`ATW_NUM_TXQ-1:0]              txq_ready,
    input logic                                 s_mac_tx_valid,
    input logic                                 s_mac_tx_sof,
    input logic                                 s_mac_tx_eof,
    input logic                                 s_mac_tx_ready,
    input logic                                 m_valid,
    input logic                                 m_sof,
    input logic                                 m_eof,
    input logic                                 m_ready,
    input logic                                 tr_hold_valid,
    input logic                                 tr_hold_set,
    input logic                                 tr_rd_valid,
    input logic                                 tr_rd_ready,
    input logic                                 tr_rsp_valid,
    input logic                                 build_underrun,
    input logic                                 build_take,
    input logic [2:0]                           pick,
    input logic [`ATW_NUM_TXQ-1:0]              drop,
    input logic [`ATW_NUM_TXQ-1:0]              stale
);

    localparam QW = `ATW_TXREQ_W;

    logic mac_open;
    logic out_open;
    logic hold_open;

    // Track open frames and the trace hold
    always_ff @(posedge clk) begin
        if (!rst_n || port_rst) begin
            mac_open <= 1'b0;
            out_open <= 1'b0;
            hold_open <= 1'b0;
        end else begin
            if (s_mac_tx_valid && s_mac_tx_ready) begin
                mac_open <= (s_mac_tx_sof || mac_open) && !s_mac_tx_eof;
            end
            if (m_valid && m_ready) begin
                out_open <= (m_sof || out_open) && !m_eof;
            end
            if (tr_hold_valid) begin
                hold_open <= tr_hold_set;
            end
        end
    end

    // Compare the request lines outside the properties. A property that names
    // txq_data copies all of it at every sampling point, and Verilator folds
    // plain flags back into the bus unless they are public.
    logic [`ATW_NUM_TXQ*QW-1:0] txq_data_prev;
    logic [`ATW_NUM_TXQ-1:0]    txq_same /*verilator public_flat_rd*/;
    logic [`ATW_NUM_TXQ-1:0]    has_body /*verilator public_flat_rd*/;

    always_ff @(posedge clk) txq_data_prev <= txq_data;

    always_comb begin
        for (int i = 0; i < `ATW_NUM_TXQ; i++) begin
            txq_same[i] = txq_data[i*QW+:QW] == txq_data_prev[i*QW+:QW];
            has_body[i] = txq_data[i*QW+`ATW_Q_HAS_BODY];
        end
    end

    // Request handshakes hold their payload. The peer delay engine withdraws a
    // waiting Pdelay_Req when its ENABLE is cleared, and its own checker
    // holds that line otherwise.
    genvar q;
    generate
        for (q = 0; q < `ATW_NUM_TXQ; q = q + 1) begin : g_line
            localparam bit MAY_WITHDRAW = (q == `ATW_TXQ_PD_REQ);

            a_txq_hold: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
                txq_valid[q] && !txq_ready[q] |=> (txq_valid[q] && txq_same[q]) ||
                                                   (MAY_WITHDRAW && !txq_valid[q]))
                else $error("atw_port_tx: TX request line %0d changed before it was taken", q);
        end
    endgenerate

    // Pdelay_Req and a two-step Sync alone have no body
    logic [`ATW_NUM_TXQ-1:0] body_expected /*verilator public_flat_rd*/;

    always_comb begin
        logic [QW-1:0] word;
        for (int i = 0; i < `ATW_NUM_TXQ; i++) begin
            word = txq_data[i*QW+:QW];
            body_expected[i] = (i == `ATW_TXQ_SYNC) ? word[`ATW_Q_ONE_STEP] : (i != `ATW_TXQ_PD_REQ);
        end
    end

    generate
        for (q = 0; q < `ATW_NUM_TXQ; q = q + 1) begin : g_body
            a_txq_body: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
                txq_valid[q] |-> has_body[q] == body_expected[q])
                else $error("atw_port_tx: TX request on line %0d %s a body", q,
                            body_expected[q] ? "without" : "with");
        end
    endgenerate

    // Every request handed over is either built or dropped and counted, never both. The ready
    // comes from a register and can be high on an empty line, which hands over nothing.
    a_take_or_drop: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        (txq_valid & txq_ready) == (drop | ({{(`ATW_NUM_TXQ - 1) {1'b0}}, build_take} << pick)) &&
        !(build_take && drop[pick]))
        else $error("atw_port_tx: TX request handed over without a build or a drop");
    a_drop_counted: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        (drop & ~stale & ~(`ATW_NUM_TXQ'(1) << `ATW_TXQ_PD_RESP)) == '0)
        else $error("atw_port_tx: TX request dropped with no counter for it");

    // No MAC TX transfer while the port is in reset
    a_mac_reset: assert property (@(posedge clk) disable iff (!rst_n)
        port_rst |-> !s_mac_tx_ready)
        else $error("atw_port_tx: MAC TX ready during port reset");

    // The MAC presents a beat in every cycle of a frame
    a_mac_contiguous: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        mac_open |-> s_mac_tx_valid)
        else $error("atw_port_tx: MAC TX left an idle cycle inside a frame");

    // The stream to the editor has no idle cycle and no nested frame
    a_out_contiguous: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        out_open |-> m_valid && !m_sof)
        else $error("atw_port_tx: idle or nested sof inside a frame to the editor");
    a_out_headed: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        !out_open && m_valid |-> m_sof)
        else $error("atw_port_tx: beat without sof to the editor");

    // The mux spends one idle cycle between frames
    a_out_gap: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        m_valid && m_ready && m_eof |=> !m_valid)
        else $error("atw_port_tx: beat to the editor in the cycle after an eof");

    // One trace hold per port, set and released in turn
    a_hold_single: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        tr_hold_valid |-> (tr_hold_set != hold_open))
        else $error("atw_port_tx: pathTrace hold %s twice", tr_hold_set ? "set" : "released");
    a_read_held: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        tr_rd_valid && tr_rd_ready |-> hold_open || (tr_hold_valid && tr_hold_set))
        else $error("atw_port_tx: pathTrace read without a hold");

    // The prefetch always covers the next entry
    a_no_underrun: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        !build_underrun)
        else $error("atw_port_tx: pathTrace entry late, frame sent with err");

endmodule

bind atw_port_tx atw_port_tx_chk u_atw_port_tx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_rst      (port_rst),
    .txq_valid     (txq_valid),
    .txq_data      (txq_data),
    .txq_ready     (txq_ready),
    .s_mac_tx_valid(s_mac_tx_valid),
    .s_mac_tx_sof  (s_mac_tx_sof),
    .s_mac_tx_eof  (s_mac_tx_eof),
    .s_mac_tx_ready(s_mac_tx_ready),
    .m_valid       (m_valid),
    .m_sof         (m_sof),
    .m_eof         (m_eof),
    .m_ready       (m_ready),
    .tr_hold_valid (tr_hold_valid),
    .tr_hold_set   (tr_hold_set),
    .tr_rd_valid   (tr_rd_valid),
    .tr_rd_ready   (tr_rd_ready),
    .tr_rsp_valid  (tr_rsp_valid),
    .build_underrun(build_underrun),
    .build_take    (build_take),
    .pick          (pick_reg),
    .drop          (drop),
    .stale         (stale_reg)
);
