// Timestamping unit checker

`include "atw_defs.vh"

module atw_tsu_chk #(
    parameter int NUM_ADD = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        port_rst,
    input logic                        reg_valid,
    input logic                        reg_write,
    input logic                        rx_sof,
    input logic                        rx_meta_valid,
    input logic [NUM_ADD-1:0]          add_valid,
    input logic [NUM_ADD-1:0]          add_grant,
    input logic [NUM_ADD-1:0]          sum_valid,
    input logic                        rx_ts_valid,
    input logic [`ATW_TS_W-1:0]        rx_ts_local,
    input logic [`ATW_TS_W-1:0]        rx_ts_dom,
    input logic [`ATW_TS_W-1:0]        rx_sof_ts,
    input logic                        tx_sof,
    input logic [`ATW_HANDLE_W-1:0]    tx_handle,
    input logic                        tx_rec_req,
    input logic                        tx_eof,
    input logic                        tx_err,
    input logic                        tx_ts_valid,
    input logic [`ATW_TS_W-1:0]        tx_ts_local,
    input logic [`ATW_TS_W-1:0]        tx_ts_dom,
    input logic [`ATW_NUM_ENGINES-1:0] rec_valid,
    input logic [`ATW_REC_W-1:0]       rec_data,
    input logic [`ATW_NUM_ENGINES-1:0] rec_ready,
    input logic                        rec_write,
    input logic [`ATW_HANDLE_W-1:0]    rec_write_handle,
    input logic                        rec_push,
    input logic                        sw_push,
    input logic                        sw_pop
);

    localparam logic [29:0] NS_LIMIT = 30'd1000000000;
    localparam int TX_LATENCY = 6;
    localparam int RECORD_LATENCY = 7;
    localparam int RX_SOF_LATENCY = 5;
    localparam int RX_LEAST = 4;
    localparam int RX_MOST = 6;
    localparam int ADD_TX_DOM = 0;
    localparam int ADD_TX_LOCAL = 1;
    localparam int ADD_RX_SOF = 2;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Check the record and the timestamps outside the properties. A property
    // that names a record or timestamp bus copies all of it at every sampling
    // point, and Verilator folds plain flags back into the bus unless they
    // are public.
    logic [`ATW_REC_W-1:0]        rec_data_prev;
    logic                         rec_same     /*verilator public_flat_rd*/;
    logic [`ATW_H_ENG]            rec_engine   /*verilator public_flat_rd*/;
    logic                         rx_sof_ns_ok /*verilator public_flat_rd*/;
    logic                         rx_ns_ok     /*verilator public_flat_rd*/;
    logic                         tx_ns_ok     /*verilator public_flat_rd*/;

    always_ff @(posedge clk) rec_data_prev <= rec_data;

    assign rec_same     = rec_data == rec_data_prev;
    assign rec_engine   = rec_data[`ATW_H_ENG];
    assign rx_sof_ns_ok = rx_sof_ts[`ATW_TS_NS] < NS_LIMIT;
    assign rx_ns_ok     = rx_ts_local[`ATW_TS_NS] < NS_LIMIT && rx_ts_dom[`ATW_TS_NS] < NS_LIMIT;
    assign tx_ns_ok     = tx_ts_local[`ATW_TS_NS] < NS_LIMIT && tx_ts_dom[`ATW_TS_NS] < NS_LIMIT;

    // Records go to exactly one engine and wait until taken
    assert property ($onehot0(rec_valid))
        else $error("atw_tsu: rec_valid %b is not one-hot", rec_valid);
    assert property (rec_valid != 0 && (rec_valid & rec_ready) == 0 && !port_rst |=>
                     $stable(rec_valid) && rec_same)
        else $error("atw_tsu: waiting record changed before it was taken");
    assert property (rec_valid != 0 |-> rec_valid[rec_engine])
        else $error("atw_tsu: record engine field does not match rec_valid");

    // Nothing enters a FIFO while the port is in reset
    assert property (port_rst |-> !rec_push && !sw_push)
        else $error("atw_tsu: store push during port reset");

    // The software store pops only in the response cycle of a register read
    assert property (sw_pop |-> $past(reg_valid && !reg_write))
        else $error("atw_tsu: software store popped without a read");

    // Fixed latencies, a port or core reset on the way cancels the egress
    // capture. Record the core reset in the history instead of clearing it,
    // because the six-cycle look back reaches across a short core reset.
    logic [TX_LATENCY-1:0] reset_history;
    always @(posedge clk) reset_history <= {reset_history[TX_LATENCY-2:0], port_rst || !rst_n};

    assert property (tx_ts_valid |-> $past(tx_sof, TX_LATENCY))
        else $error("atw_tsu: tx_ts_valid without a tx_sof six cycles earlier");
    assert property ($past(tx_sof, TX_LATENCY) && reset_history == '0 |-> tx_ts_valid)
        else $error("atw_tsu: tx_ts_valid missing six cycles after tx_sof");
    assert property (rec_write |-> $past(tx_sof, RECORD_LATENCY))
        else $error("atw_tsu: record written other than seven cycles after tx_sof");

    // The shared adder grants one requester a cycle, the lowest index first,
    // so the egress sums never wait
    assert property ($onehot0(add_grant) && (add_grant & ~add_valid) == '0)
        else $error("atw_tsu: adder grant %b for requests %b", add_grant, add_valid);
    assert property (add_valid != '0 |-> (add_grant & add_valid) == (add_valid & -add_valid))
        else $error("atw_tsu: adder grant %b is not the lowest request of %b", add_grant, add_valid);
    assert property (add_valid[ADD_TX_DOM] |-> add_grant[ADD_TX_DOM])
        else $error("atw_tsu: egress domain sum waited");
    assert property (add_valid[ADD_TX_LOCAL] |-> add_grant[ADD_TX_LOCAL])
        else $error("atw_tsu: egress LocalClock sum waited");

    // MAC RX takes the sof timestamp five cycles after rx_sof, so its sum
    // leaves the adder by then. Follow every sof on its own, because a sof
    // that cuts a frame can come in the cycle after the frame's sof. Bit a
    // of rx_sof_ages marks a sof a cycles old whose sum has not left.
    logic [RX_SOF_LATENCY+1:0] rx_sof_ages;
    int rx_meta_age;

    // A sof that cuts the frame after its meta_valid puts its sum ahead of
    // the message sums, so each one widens the message window by a cycle
    int rx_meta_sofs;
    always @(posedge clk) begin
        if (!rst_n) begin
            rx_sof_ages <= '0;
            rx_meta_age <= -1;
            rx_meta_sofs <= 0;
        end else begin
            logic [RX_SOF_LATENCY+1:0] ages;
            bit taken;
            ages  = rx_sof_ages;
            taken = 1'b0;
            for (int a = RX_SOF_LATENCY + 1; a >= 0; a--) begin
                if (sum_valid[ADD_RX_SOF] && ages[a] && !taken) begin
                    ages[a] = 1'b0;
                    taken   = 1'b1;
                end
            end
            ages = ages << 1;
            if (rx_sof) ages[1] = 1'b1;
            rx_sof_ages <= ages;
            if (rx_meta_valid) rx_meta_sofs <= int'(rx_sof);
            else if (rx_sof) rx_meta_sofs <= rx_meta_sofs + 1;
            if (rx_meta_valid) rx_meta_age <= 1;
            else if (rx_ts_valid) rx_meta_age <= -1;
            else if (rx_meta_age >= 0) rx_meta_age <= rx_meta_age + 1;
        end
    end

    assert property (!rx_sof_ages[RX_SOF_LATENCY+1])
        else $error("atw_tsu: sof sum not out %0d cycles after rx_sof", RX_SOF_LATENCY);
    assert property (sum_valid[ADD_RX_SOF] |-> rx_sof_ages != '0)
        else $error("atw_tsu: sof sum without an rx_sof");
    assert property (rx_ts_valid |-> rx_meta_age >= RX_LEAST && rx_meta_age <= RX_MOST + rx_meta_sofs)
        else $error("atw_tsu: rx_ts_valid %0d cycles after rx_meta_valid, %0d sofs since", rx_meta_age,
                    rx_meta_sofs);
    assert property (rx_meta_age <= RX_MOST + rx_meta_sofs)
        else $error("atw_tsu: rx_ts_valid missing %0d cycles after rx_meta_valid, %0d sofs since",
                    RX_MOST + rx_meta_sofs, rx_meta_sofs);
    assert property (rx_meta_valid |-> rx_meta_age < 0)
        else $error("atw_tsu: rx_meta_valid while a message sum is pending");

    // Frames on PHY TX are far longer than the capture window
    assert property (tx_sof |=> !tx_sof [*7])
        else $error("atw_tsu: tx_sof again within seven cycles");
    // Only a port reset, which cancels the record, cuts such a frame short
    logic cut_allowed;
    always @(posedge clk) begin
        if (!rst_n) cut_allowed <= 1'b0;
        else if (tx_sof) cut_allowed <= port_rst;
        else if (port_rst) cut_allowed <= 1'b1;
    end

    assert property (tx_sof && tx_rec_req |-> !tx_eof ##1 (!tx_eof || cut_allowed || port_rst) [*RECORD_LATENCY])
        else $error("atw_tsu: a frame that asks for a record ended before its record was written");

    // Follow the frame on PHY TX. A record is written for the frame in
    // flight with that frame's handle, and committed only by a good eof of
    // the same frame.
    logic                     frame_open;
    logic [`ATW_HANDLE_W-1:0] frame_handle;
    logic                     frame_written;

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            frame_open    <= 1'b0;
            frame_written <= 1'b0;
        end else begin
            if (tx_sof) begin
                frame_open    <= 1'b1;
                frame_handle  <= tx_handle;
                frame_written <= 1'b0;
            end else if (tx_eof) begin
                frame_open    <= 1'b0;
                frame_written <= 1'b0;
            end else if (rec_write) begin
                frame_written <= 1'b1;
            end
        end
    end

    assert property (rec_write |-> frame_open && !frame_written && rec_write_handle == frame_handle)
        else $error("atw_tsu: record written outside its frame or with another frame's handle");
    assert property (rec_push |-> tx_eof && !tx_err && !port_rst && frame_open && frame_written)
        else $error("atw_tsu: record committed other than by a good eof of its own frame");
    assert property (tx_eof && !tx_err && !port_rst && frame_open && frame_written |-> rec_push)
        else $error("atw_tsu: written record not committed at a good eof");

    // Every timestamp keeps nanoseconds below one second
    assert property (rx_sof_ns_ok)
        else $error("atw_tsu: rx_sof_ts nanoseconds out of range");
    assert property (rx_ts_valid |-> rx_ns_ok)
        else $error("atw_tsu: ingress timestamp nanoseconds out of range");
    assert property (tx_ts_valid |-> tx_ns_ok)
        else $error("atw_tsu: egress timestamp nanoseconds out of range");

endmodule

bind atw_tsu atw_tsu_chk u_atw_tsu_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_rst     (port_rst),
    .reg_valid    (reg_valid),
    .reg_write    (reg_write),
    .rx_sof       (rx_sof),
    .rx_meta_valid(rx_meta_valid),
    .add_valid    (add_valid),
    .add_grant    (add_grant),
    .sum_valid    (sum_valid),
    .rx_ts_valid  (rx_ts_valid),
    .rx_ts_local  (rx_ts_local),
    .rx_ts_dom    (rx_ts_dom),
    .rx_sof_ts    (rx_sof_ts),
    .tx_sof       (tx_sof),
    .tx_handle    (tx_handle),
    .tx_rec_req   (tx_rec_req),
    .tx_eof       (tx_eof),
    .tx_err       (tx_err),
    .tx_ts_valid  (tx_ts_valid),
    .tx_ts_local  (tx_ts_local),
    .tx_ts_dom    (tx_ts_dom),
    .rec_valid    (rec_valid),
    .rec_data     (rec_data),
    .rec_ready    (rec_ready),
    .rec_write    (rec_write),
    .rec_write_handle(record[`ATW_R_HANDLE]),
    .rec_push     (rec_push),
    .sw_push      (sw_push),
    .sw_pop       (sw_pop)
);

// Timestamp store checker

module atw_tsu_store_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 16,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               s_commit,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [LEVEL_W-1:0] level,
    input logic               write,
    input logic               push,
    input logic               pop,
    input logic               fetch
);

    logic [WIDTH-1:0] expected[$];

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Level is exact and never passes the depth
    assert property (level <= DEPTH)
        else $error("atw_tsu_store: level %0d above depth %0d", level, DEPTH);
    assert property ((level == DEPTH) |-> !push && !write)
        else $error("atw_tsu_store: write or commit while full");
    assert property (s_ready == (!clear && level != DEPTH))
        else $error("atw_tsu_store: s_ready does not match level %0d", level);
    assert property (clear |=> (level == 0) && !m_valid)
        else $error("atw_tsu_store: clear left level %0d", level);
    assert property (!clear |=> (level == $past(level) + ($past(push) ? 1 : 0) - ($past(pop) ? 1 : 0)))
        else $error("atw_tsu_store: level %0d does not follow push and pop", level);

    // The single RAM port serves one write or one fetch, never from an empty store
    assert property (!(write && fetch))
        else $error("atw_tsu_store: write and fetch in one cycle");
    assert property (fetch |-> (level > (pop ? 1 : 0)))
        else $error("atw_tsu_store: fetch with no stored entry behind the head");
    assert property (m_valid |-> level != 0)
        else $error("atw_tsu_store: head valid in an empty store");
    assert property (pop |-> m_valid && level != 0)
        else $error("atw_tsu_store: pop of an empty store");

    // Compare the head with its last value outside the property, which then
    // samples a public flag and not the head
    logic [WIDTH-1:0] m_data_prev;
    logic             m_data_same /*verilator public_flat_rd*/;

    always_ff @(posedge clk) m_data_prev <= m_data;

    assign m_data_same = m_data == m_data_prev;

    // The head waits unchanged until it is taken
    assert property (m_valid && !m_ready && !clear |=> m_valid && m_data_same)
        else $error("atw_tsu_store: head changed before it was taken");

    // The head is filled within one cycle of a commit into an empty store
    assert property (level != 0 && !m_valid && !write && !clear |=> m_valid)
        else $error("atw_tsu_store: head not fetched although level is %0d", $past(level));

    // Commit only a slot written since the last commit
    logic             written;
    logic [WIDTH-1:0] written_data;

    always_ff @(posedge clk) begin
        if (!rst_n || clear || push) begin
            written <= 1'b0;
        end else if (write) begin
            written      <= 1'b1;
            written_data <= s_data;
        end
    end

    assert property (push |-> written || write)
        else $error("atw_tsu_store: commit without a written slot");

    // Keep entries in commit order
    always @(posedge clk) begin
        if (!rst_n || clear) begin
            expected.delete();
        end else begin
            if (m_valid) begin
                if (expected.size() == 0) begin
                    $error("atw_tsu_store: head valid but no entry was pushed");
                end else if (m_data !== expected[0]) begin
                    $error("atw_tsu_store: head %h is not the oldest entry %h", m_data, expected[0]);
                end
            end
            if (pop && expected.size() != 0) begin
                void'(expected.pop_front());
            end
            if (push) begin
                expected.push_back(write ? s_data : written_data);
            end
        end
    end

endmodule

bind atw_tsu_store atw_tsu_store_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_atw_tsu_store_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (clear),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data  (s_data),
    .s_commit(s_commit),
    .m_valid (m_valid),
    .m_ready (m_ready),
    .m_data  (m_data),
    .level   (level),
    .write   (write),
    .push    (push),
    .pop    (pop),
    .fetch  (fetch)
);
