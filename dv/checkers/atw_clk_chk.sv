// Clock unit checker

module atw_clk_chk #(
    parameter NUM_DOMAINS = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [109:0]                local_time,
    input logic [NUM_DOMAINS*110-1:0]  dom_time,
    input logic [NUM_DOMAINS*4-1:0]    dom_step_epoch,
    input logic [NUM_DOMAINS*48-1:0]   tod_sec,
    input logic [NUM_DOMAINS*30-1:0]   tod_ns,
    input logic [NUM_DOMAINS*16-1:0]   tod_frac,
    input logic [NUM_DOMAINS*4-1:0]    tod_epoch,
    input logic [11:0]                 irq_event
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // LocalClock never steps
    assert property (local_time[61:32] < 30'd1000000000)
        else $error("atw_clk: LocalClock nanoseconds out of range");
    assert property ($past(rst_n) |-> local_time >= $past(local_time))
        else $error("atw_clk: LocalClock did not advance");

    // Domain clocks advance unless the step epoch moves
    genvar d;
    generate
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin : g_dom
            // Slices are used directly because Verilator mis-samples $past of
            // a net declared in a generate block.
            assert property (dom_time[d*110+32 +: 30] < 30'd1000000000)
                else $error("atw_clk: domain %0d nanoseconds out of range", d);
            // Seconds wrap modulo 2^48, which a stepped clock can reach
            assert property ($past(rst_n) && dom_step_epoch[d*4 +: 4] == $past(dom_step_epoch[d*4 +: 4])
                             |-> dom_time[d*110 +: 110] >= $past(dom_time[d*110 +: 110])
                                 || ($past(dom_time[d*110+62 +: 48]) == '1 && dom_time[d*110+62 +: 48] == '0))
                else $error("atw_clk: domain %0d time went backwards without a step", d);
            assert property ({tod_sec[d*48 +: 48], tod_ns[d*30 +: 30], tod_frac[d*16 +: 16]} == dom_time[d*110+16 +: 94]
                             && tod_epoch[d*4 +: 4] == dom_step_epoch[d*4 +: 4])
                else $error("atw_clk: domain %0d time of day differs from the broadcast", d);
            assert property ($past(rst_n) && dom_step_epoch[d*4 +: 4] != $past(dom_step_epoch[d*4 +: 4]) |-> irq_event[11])
                else $error("atw_clk: domain %0d stepped without the step event", d);
        end
    endgenerate

endmodule

bind atw_clk atw_clk_chk #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_atw_clk_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .local_time    (local_time),
    .dom_time      (dom_time),
    .dom_step_epoch(dom_step_epoch),
    .tod_sec       (tod_sec),
    .tod_ns        (tod_ns),
    .tod_frac      (tod_frac),
    .tod_epoch     (tod_epoch),
    .irq_event     (irq_event)
);
