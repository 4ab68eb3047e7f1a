// APB access phase that meets a core reset

localparam int APR_WATCH = 200;
localparam logic [31:0] APR_PD_INTERVAL_RESET = 32'd80_000_000;

typedef struct {
  string label;
  bit write;
  logic [15:0] addr;
  int reset_first;
  int reset_cycles;
} apr_case_t;

int apr_checked;

// Drive one access by hand: setup in step 0, access phase from step 1, with
// rst_n low in steps reset_first to reset_first + reset_cycles - 1. Step t
// reads PREADY as the design shows it in cycle t, then drives cycle t.
task automatic apr_access(apr_case_t plan, logic [31:0] wdata, output int ready_step,
                          output logic [31:0] rdata, output logic slverr);
  int step;
  rel_after_tick();
  inst[0].vif.psel = 1;
  inst[0].vif.penable = 0;
  inst[0].vif.pwrite = plan.write;
  inst[0].vif.paddr = plan.addr;
  inst[0].vif.pwdata = plan.write ? wdata : 32'd0;
  inst[0].vif.pstrb = plan.write ? 4'hF : 4'h0;
  if (plan.reset_first == 0) inst[0].set_reset(0);
  ready_step = -1;
  rdata = 'x;
  slverr = 'x;
  step = 0;
  while (ready_step < 0 && step < plan.reset_first + plan.reset_cycles + APR_WATCH) begin
    rel_after_tick();
    step++;
    if (inst[0].vif.pready === 1'b1) begin
      ready_step = step;
      rdata = inst[0].vif.prdata;
      slverr = inst[0].vif.pslverr;
    end
    inst[0].vif.penable = 1;
    if (step == plan.reset_first) inst[0].set_reset(0);
    if (step == plan.reset_first + plan.reset_cycles) inst[0].set_reset(1);
  end

  // Release the bus after the cycle with PREADY, or after the watch
  rel_after_tick();
  inst[0].apb.idle();
  if (!inst[0].rst_n) inst[0].set_reset(1);
endtask

task automatic apr_run(apr_case_t plan);
  int ready_step;
  int answer_step;
  logic [31:0] rdata;
  logic slverr;
  logic [31:0] wdata;
  logic [31:0] value;
  wdata = 32'h5A00_0000 | 32'(apr_checked);
  apr_access(plan, wdata, ready_step, rdata, slverr);

  // The first cycle after the reset with PSEL and PENABLE high counts as the setup
  answer_step = ((plan.reset_first + plan.reset_cycles > 1) ? plan.reset_first + plan.reset_cycles : 1) + 6;
  if (ready_step < 0) begin
    $display("apb_reset: %s: %s %h, PREADY low for the %0d cycles watched after the reset",
             plan.label, plan.write ? "write" : "read", plan.addr, APR_WATCH);
  end else begin
    $display("apb_reset: %s: %s %h, PREADY in access cycle %0d (expected %0d), PSLVERR %b, PRDATA %h",
             plan.label, plan.write ? "write" : "read", plan.addr, ready_step, answer_step, slverr, rdata);
  end
  apr_checked++;
  if (ready_step < 0) begin
    inst[0].error($sformatf("%s: the access phase got no PREADY in %0d cycles after the reset", plan.label,
                            APR_WATCH));

    // Leave the stuck access behind with a core reset of its own
    rel_after_tick();
    inst[0].set_reset(0);
    rel_after_tick(2);
    inst[0].set_reset(1);
  end else begin
    if (ready_step != answer_step) begin
      inst[0].error($sformatf("%s: PREADY in access cycle %0d, expected %0d (the sixth cycle after the first one out of reset)",
                              plan.label, ready_step, answer_step));
    end
    if (slverr !== 1'b1) inst[0].error($sformatf("%s: PSLVERR %b with PREADY, expected 1", plan.label, slverr));
    if (!plan.write && rdata !== 32'd0) inst[0].error($sformatf("%s: PRDATA %h with PREADY, expected 0", plan.label, rdata));
  end
  rel_after_tick(4);

  // The refused write left its register at the reset value
  apb_expect(0, SCRATCH, 32'd0, $sformatf("%s: SCRATCH after the access", plan.label));
  apb_expect(0, PD_INTERVAL, APR_PD_INTERVAL_RESET, $sformatf("%s: PD_INTERVAL after the access", plan.label));

  // The next accesses are normal
  apb_expect(0, ID, `ATW_ID_VALUE, $sformatf("%s: ID after the access", plan.label));
  apb_write(0, SCRATCH, wdata ^ 32'hFFFF_FFFF);
  apb_expect(0, SCRATCH, wdata ^ 32'hFFFF_FFFF, $sformatf("%s: SCRATCH written after the access", plan.label));
endtask

task automatic test_apb_reset();
  apr_case_t plan[$];
  int firsts[4] = '{0, 1, 3, 5};
  int lengths[3] = '{1, 3, 12};
  start_watchdog(200_000);
  hops = 1;
  apr_checked = 0;
  build_line(1, 100.0);
  power_up(1);
  configure(0);
  gm.run();
  partner.run();
  wait_ns(2.0 * SYNC_NS);

  // Reads of ID and writes to a global and a unit register, with resets of
  // one or more cycles from the setup cycle to access cycle 5
  foreach (lengths[n]) begin
    foreach (firsts[k]) begin
      plan.push_back('{$sformatf("read of ID, %0d-cycle reset from %s", lengths[n],
                                 firsts[k] ? $sformatf("access cycle %0d", firsts[k]) : "the setup cycle"),
                       0, ID, firsts[k], lengths[n]});
      plan.push_back('{$sformatf("write of SCRATCH, %0d-cycle reset from %s", lengths[n],
                                 firsts[k] ? $sformatf("access cycle %0d", firsts[k]) : "the setup cycle"),
                       1, SCRATCH, firsts[k], lengths[n]});
      plan.push_back('{$sformatf("write of PD_INTERVAL, %0d-cycle reset from %s", lengths[n],
                                 firsts[k] ? $sformatf("access cycle %0d", firsts[k]) : "the setup cycle"),
                       1, PD_INTERVAL, firsts[k], lengths[n]});
    end
  end
  foreach (plan[k]) apr_run(plan[k]);
  configure(0);
  $display("apb_reset: %0d accesses that met a core reset checked", apr_checked);
  finish(1);
endtask
