// Periodic start generator checker

module atw_io_gen_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        arm_valid,
    input logic [29:0] arm_period_ns
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // The alignment engine hands over the period as whole seconds and nanoseconds below one second
    assert property (arm_valid |-> (arm_period_ns < 30'd1000000000))
        else $error("atw_io_gen: %0d ns of a period handed over, not below one second", arm_period_ns);

endmodule

bind atw_io_gen atw_io_gen_chk u_atw_io_gen_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .arm_valid    (arm_valid),
    .arm_period_ns(arm_period_ns)
);
