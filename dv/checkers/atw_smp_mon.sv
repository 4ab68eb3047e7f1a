// Servo sample monitor

`include "atw_defs.vh"

module atw_smp_mon (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  smp_valid,
    input logic [`ATW_SMP_W-1:0] smp_data,
    input logic                  smp_ready
);

  int inst_index;

  initial inst_index = atw_smp_pkg::inst_of($sformatf("%m"));

  // Pass every sample taken to the testbench, which knows the frames it spoiled
  always @(posedge clk) begin
    if (rst_n && smp_valid && smp_ready) atw_smp_pkg::record(inst_index, smp_data);
  end

endmodule

bind atw_servo atw_smp_mon u_atw_smp_mon (
    .clk      (clk),
    .rst_n    (rst_n),
    .smp_valid(smp_valid),
    .smp_data (smp_data),
    .smp_ready(smp_ready)
);
