// Timestamping unit checker

`include "atw_defs.vh"

module atw_tsu_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        port_rst,
    input logic                        reg_valid,
    input logic                        reg_write,
    input logic                        rx_meta_valid,
    input logic                        rx_ts_valid,
    input logic [`ATW_TS_W-1:0]        rx_ts_local,
    input logic [`ATW_TS_W-1:0]        rx_ts_dom,
    input logic [`ATW_TS_W-1:0]        rx_sof_ts,
    input logic                        tx_sof,
    input logic                        tx_ts_valid,
    input logic [`ATW_TS_W-1:0]        tx_ts_local,
    input logic [`ATW_TS_W-1:0]        tx_ts_dom,
    input logic [`ATW_NUM_ENGINES-1:0] rec_valid,
    input logic [`ATW_REC_W-1:0]       rec_data,
    input logic [`ATW_NUM_ENGINES-1:0] rec_ready,
    input logic                        rec_push,
    input logic                        sw_push,
    input logic                        sw_pop
);

    localparam logic [29:0] NS_LIMIT = 30'd1000000000;
    localparam int TX_LATENCY = 6;
    localparam int RX_LATENCY = 3;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Records go to exactly one engine and wait until taken
    assert property ($onehot0(rec_valid))
        else $error("atw_tsu: rec_valid %b is not one-hot", rec_valid);
    assert property (rec_valid != 0 && (rec_valid & rec_ready) == 0 && !port_rst |=>
                     $stable(rec_valid) && $stable(rec_data))
        else $error("atw_tsu: waiting record changed before it was taken");
    assert property (rec_valid != 0 |-> rec_valid[rec_data[`ATW_H_ENG]])
        else $error("atw_tsu: record engine field does not match rec_valid");

    // Nothing enters a FIFO while the port is in reset
    assert property (port_rst |-> !rec_push && !sw_push)
        else $error("atw_tsu: FIFO push during port reset");

    // The software FIFO pops only on a register read
    assert property (sw_pop |-> reg_valid && !reg_write)
        else $error("atw_tsu: software FIFO popped without a read");

    // Fixed latencies, a port reset on the way cancels the egress capture
    logic [TX_LATENCY-1:0] reset_history;
    always @(posedge clk) begin
        if (!rst_n) reset_history <= '0;
        else reset_history <= {reset_history[TX_LATENCY-2:0], port_rst};
    end

    assert property (tx_ts_valid |-> $past(tx_sof, TX_LATENCY))
        else $error("atw_tsu: tx_ts_valid without a tx_sof six cycles earlier");
    assert property ($past(tx_sof, TX_LATENCY) && reset_history == '0 |-> tx_ts_valid)
        else $error("atw_tsu: tx_ts_valid missing six cycles after tx_sof");
    assert property (rec_push |-> $past(tx_sof, TX_LATENCY))
        else $error("atw_tsu: record pushed other than six cycles after tx_sof");
    assert property (rx_ts_valid == $past(rx_meta_valid, RX_LATENCY))
        else $error("atw_tsu: rx_ts_valid not three cycles after rx_meta_valid");

    // Frames on PHY TX are far longer than the capture window
    assert property (tx_sof |=> !tx_sof [*7])
        else $error("atw_tsu: tx_sof again within seven cycles");

    // Every timestamp keeps nanoseconds below one second
    assert property (rx_sof_ts[`ATW_TS_NS] < NS_LIMIT)
        else $error("atw_tsu: rx_sof_ts nanoseconds out of range");
    assert property (rx_ts_valid |-> rx_ts_local[`ATW_TS_NS] < NS_LIMIT &&
                                     rx_ts_dom[`ATW_TS_NS] < NS_LIMIT)
        else $error("atw_tsu: ingress timestamp nanoseconds out of range");
    assert property (tx_ts_valid |-> tx_ts_local[`ATW_TS_NS] < NS_LIMIT &&
                                     tx_ts_dom[`ATW_TS_NS] < NS_LIMIT)
        else $error("atw_tsu: egress timestamp nanoseconds out of range");

endmodule

bind atw_tsu atw_tsu_chk u_atw_tsu_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_rst     (port_rst),
    .reg_valid    (reg_valid),
    .reg_write    (reg_write),
    .rx_meta_valid(rx_meta_valid),
    .rx_ts_valid  (rx_ts_valid),
    .rx_ts_local  (rx_ts_local),
    .rx_ts_dom    (rx_ts_dom),
    .rx_sof_ts    (rx_sof_ts),
    .tx_sof       (tx_sof),
    .tx_ts_valid  (tx_ts_valid),
    .tx_ts_local  (tx_ts_local),
    .tx_ts_dom    (tx_ts_dom),
    .rec_valid    (rec_valid),
    .rec_data     (rec_data),
    .rec_ready    (rec_ready),
    .rec_push     (rec_push),
    .sw_push      (sw_push),
    .sw_pop       (sw_pop)
);
