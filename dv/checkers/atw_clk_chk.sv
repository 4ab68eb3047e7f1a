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
    input logic [109:0] time_value,
    input logic [  3:0] step_epoch,
    input logic         stepped,
    input logic [ 37:0] inc_reg,
    input logic [  4:0] base_ns_reg,
    input logic [ 31:0] base_frac_reg,
    input logic [ 31:0] adj_reg,
    input logic [ 31:0] slew_rate_reg
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    wire [36:0] base = {base_ns_reg, base_frac_reg};

    // Keep INC, ADJ and SLEW_RATE of the last three cycles
    logic [36:0] base_history[3];
    logic [31:0] rate_history[3];
    logic [31:0] adj_past;
    logic [ 2:0] run;

    always_ff @(posedge clk) begin
        base_history <= '{base, base_history[0], base_history[1]};
        rate_history <= '{slew_rate_reg, rate_history[0], rate_history[1]};
        adj_past <= adj_reg;
        run <= !rst_n ? 3'd0 : (run == 3'd4) ? run : run + 3'd1;
    end

    // Slew of the cycle: the increment less INC and ADJ of the cycle before
    wire signed [39:0] slew = $signed({2'b00, inc_reg}) - $signed({3'b000, base_history[0]})
                            - $signed({{8{adj_past[31]}}, adj_past});
    wire [39:0] rate_forward = {8'd0, rate_history[1]};
    wire [39:0] half_base = {4'd0, base_history[2][36:1]};
    wire [39:0] rate_limit = {8'd0, rate_history[2]};
    wire [39:0] rate_back = (half_base < rate_limit) ? half_base : rate_limit;
    wire        inc_usable = base_history[0][36:32] >= 5'd2 && base_history[1][36:32] >= 5'd2
                          && base_history[2][36:32] >= 5'd2;

    // Flags for the property, public so that it samples them and not the
    // history arrays
    logic       usable_flag /*verilator public_flat_rd*/;
    logic       slew_ok     /*verilator public_flat_rd*/;

    assign usable_flag = inc_usable;
    assign slew_ok = slew <= $signed(rate_forward) && -slew <= $signed(rate_back);

    // A slew takes at most SLEW_RATE forward and the smaller of SLEW_RATE and
    // half of INC back in each cycle, once INC is at least 2 ns
    assert property (run == 3'd4 && usable_flag |-> slew_ok)
        else $error("atw_clk_dom: slew %0d outside +%0d and -%0d", slew, rate_forward, rate_back);

    // The step epoch moves exactly in the cycle after stepped
    assert property ($past(rst_n) |-> stepped == (step_epoch != $past(step_epoch)))
        else $error("atw_clk_dom: stepped does not match the epoch change");

endmodule

bind atw_clk_dom atw_clk_dom_chk u_atw_clk_dom_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .time_value   (time_value),
    .step_epoch   (step_epoch),
    .stepped      (stepped),
    .inc_reg      (inc_reg),
    .base_ns_reg  (base_ns_reg),
    .base_frac_reg(base_frac_reg),
    .adj_reg      (adj_reg),
    .slew_rate_reg(slew_rate_reg)
);
