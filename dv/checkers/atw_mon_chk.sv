// Monitor checker

module atw_mon_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        active_reg,
    input logic        fault_reg,
    input logic [15:0] run_reg,
    input logic [15:0] persist_need,
    input logic        irq_fault_reg,
    input logic [8:0]  pps_count_reg,
    input logic [8:0]  pps_target
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Fault only after a full run
    assert property (active_reg |-> (run_reg >= persist_need) || (run_reg == 16'hFFFF))
        else $error("atw_mon: fault active after a run of %0d", run_reg);
    assert property ($rose(active_reg) |-> fault_reg)
        else $error("atw_mon: sticky fault not set");
    assert property ($rose(active_reg) |-> irq_fault_reg)
        else $error("atw_mon: fault raised without an interrupt");
    assert property (irq_fault_reg |=> !irq_fault_reg)
        else $error("atw_mon: fault interrupt longer than one cycle");

    // Average set never overfills
    assert property (pps_count_reg < pps_target)
        else $error("atw_mon: 1PPS set holds %0d of %0d edges", pps_count_reg, pps_target);

endmodule

bind atw_mon atw_mon_chk u_atw_mon_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .active_reg   (active_reg),
    .fault_reg    (fault_reg),
    .run_reg      (run_reg),
    .persist_need (persist_need),
    .irq_fault_reg(irq_fault_reg),
    .pps_count_reg(pps_count_reg),
    .pps_target   (pps_target)
);
