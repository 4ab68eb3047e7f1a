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

    // Compare the clocks outside the properties, against the values of the
    // last edge. A property that names a time bus copies all of it at every
    // sampling point, and Verilator folds plain flags back into the bus
    // unless they are public.
    logic [109:0]              local_time_prev;
    logic [NUM_DOMAINS*110-1:0] dom_time_prev;
    logic                      local_ns_ok  /*verilator public_flat_rd*/;
    logic                      local_ahead  /*verilator public_flat_rd*/;
    logic [NUM_DOMAINS-1:0]    dom_ns_ok    /*verilator public_flat_rd*/;
    logic [NUM_DOMAINS-1:0]    dom_ahead    /*verilator public_flat_rd*/;
    logic [NUM_DOMAINS-1:0]    tod_match    /*verilator public_flat_rd*/;

    always_ff @(posedge clk) begin
        local_time_prev <= local_time;
        dom_time_prev   <= dom_time;
    end

    always_comb begin
        local_ns_ok = local_time[61:32] < 30'd1000000000;
        local_ahead = local_time >= local_time_prev;
        for (int i = 0; i < NUM_DOMAINS; i++) begin
            dom_ns_ok[i] = dom_time[i*110+32+:30] < 30'd1000000000;
            dom_ahead[i] = dom_time[i*110+:110] >= dom_time_prev[i*110+:110]
                || (dom_time_prev[i*110+62+:48] == '1 && dom_time[i*110+62+:48] == '0);
            tod_match[i] = {tod_sec[i*48+:48], tod_ns[i*30+:30], tod_frac[i*16+:16]}
                == dom_time[i*110+16+:94];
        end
    end

    // LocalClock never steps
    assert property (local_ns_ok)
        else $error("atw_clk: LocalClock nanoseconds out of range");
    assert property ($past(rst_n) |-> local_ahead)
        else $error("atw_clk: LocalClock did not advance");

    // Domain clocks advance unless the step epoch moves
    genvar d;
    generate
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin : g_dom
            // Slices are used directly because Verilator mis-samples $past of
            // a net declared in a generate block.
            assert property (dom_ns_ok[d])
                else $error("atw_clk: domain %0d nanoseconds out of range", d);
            // Seconds wrap modulo 2^48, which a stepped clock can reach
            assert property ($past(rst_n) && dom_step_epoch[d*4 +: 4] == $past(dom_step_epoch[d*4 +: 4])
                             |-> dom_ahead[d])
                else $error("atw_clk: domain %0d time went backwards without a step", d);
            assert property (tod_match[d] && tod_epoch[d*4 +: 4] == dom_step_epoch[d*4 +: 4])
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

// Domain clock checker

module atw_clk_dom_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] step_epoch,
    input logic         stepped,
    input logic [ 37:0] inc_reg,
    input logic [  4:0] base_ns_reg,
    input logic [ 31:0] base_frac_reg,
    input logic [ 31:0] adj_reg,
    input logic [ 37:0] slew_step_reg,
    input logic         request_valid,
    input logic         slot,
    input logic         waiting_reg,
    input logic         in_flight
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // The increment is INC + ADJ + the held slew step of the cycle before
    wire [37:0] inc_expected = {1'b0, base_ns_reg, base_frac_reg} + {{6{adj_reg[31]}}, adj_reg} + slew_step_reg;
    logic [37:0] inc_expected_past;
    always_ff @(posedge clk) inc_expected_past <= inc_expected;

    assert property ($past(rst_n) |-> inc_reg == inc_expected_past)
        else $error("atw_clk_dom: increment %h, INC + ADJ + slew %h", inc_reg, inc_expected_past);

    // The step epoch moves exactly in the cycle after stepped
    assert property ($past(rst_n) |-> stepped == (step_epoch != $past(step_epoch)))
        else $error("atw_clk_dom: stepped does not match the epoch change");

    // One time command in progress, and a waiting one starts within three
    // cycles, the wait for the domain's slot
    assert property (!(waiting_reg && in_flight))
        else $error("atw_clk_dom: a command waits while one is in flight");
    int wait_run;
    always_ff @(posedge clk) wait_run <= (!rst_n || !waiting_reg) ? 0 : wait_run + 1;
    logic wait_ok /*verilator public_flat_rd*/;
    assign wait_ok = wait_run < 3;
    assert property (waiting_reg |-> wait_ok)
        else $error("atw_clk_dom: time command waited %0d cycles for its slot", wait_run);
    assert property (waiting_reg |-> request_valid)
        else $error("atw_clk_dom: waiting command not offered");

endmodule

bind atw_clk_dom atw_clk_dom_chk u_atw_clk_dom_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .step_epoch   (step_epoch),
    .stepped      (stepped),
    .inc_reg      (inc_reg),
    .base_ns_reg  (base_ns_reg),
    .base_frac_reg(base_frac_reg),
    .adj_reg      (adj_reg),
    .slew_step_reg(slew_step_reg),
    .request_valid(request_valid),
    .slot         (slot),
    .waiting_reg  (waiting_reg),
    .in_flight    (in_flight)
);

// Step and slew unit checker

module atw_clk_adj_chk #(
    parameter SLOT_SHIFT = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [SLOT_SHIFT-1:0] slot_reg,
    input logic        read_valid_reg,
    input logic [63:0] read_left_reg,
    input logic [31:0] read_rate_reg,
    input logic [35:0] read_half_reg,
    input logic [37:0] step_chosen,
    input logic [63:0] left_chosen
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Visit the slots in turn
    assert property ($past(rst_n) |-> slot_reg == $past(slot_reg) + 1'b1)
        else $error("atw_clk_adj: slot %0d follows slot %0d", slot_reg, $past(slot_reg));

    // A chosen slew step is at most SLEW_RATE forward and the smaller of
    // SLEW_RATE and half of INC back, and the slots it covers take exactly
    // that much off the amount left
    wire signed [63:0] step_wide = {{26{step_chosen[37]}}, step_chosen};
    wire signed [63:0] rate_wide = {32'd0, read_rate_reg};
    wire signed [63:0] back_wide = ({28'd0, read_half_reg} < rate_wide) ? {28'd0, read_half_reg} : rate_wide;
    logic step_ok /*verilator public_flat_rd*/;
    logic split_ok /*verilator public_flat_rd*/;
    assign step_ok = step_wide <= rate_wide && -step_wide <= back_wide;
    assign split_ok = left_chosen == read_left_reg - (step_wide <<< SLOT_SHIFT);

    assert property (read_valid_reg |-> step_ok)
        else $error("atw_clk_adj: slew step %0d outside +%0d and -%0d", step_wide, rate_wide, back_wide);
    assert property (read_valid_reg |-> split_ok)
        else $error("atw_clk_adj: slew left %h after step %0d from %h", left_chosen, step_wide, read_left_reg);

endmodule

bind atw_clk_adj atw_clk_adj_chk #(
    .SLOT_SHIFT(SLOT_SHIFT)
) u_atw_clk_adj_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_reg      (slot_reg),
    .read_valid_reg(read_valid_reg),
    .read_left_reg (read_left_reg),
    .read_rate_reg (read_rate_reg),
    .read_half_reg (read_half_reg),
    .step_chosen   (step_chosen),
    .left_chosen   (left_chosen)
);
