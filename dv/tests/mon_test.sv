// Monitor comparison, 1PPS and max|TE|

atw_mon_model mon_model;
longint mon_phase_cycle;
longint mon_period;
bit mon_stepped;
int mon_checks;

// Find a comparison cycle from the moment MON_COMPARES moves
task automatic mon_learn_phase();
  logic [31:0] count_before;
  logic [31:0] count_after;
  apb_read(0, R_MON_COMPARES, count_before);
  count_after = count_before;
  while (count_after == count_before) apb_read(0, R_MON_COMPARES, count_after);
  mon_phase_cycle = inst[0].cycle;
  $display("mon: comparison seen near cycle %0d", mon_phase_cycle);
endtask

// Wait for the middle of the next comparison period
task automatic mon_mid_period();
  longint target;
  target = mon_phase_cycle + mon_period / 2;
  while (target <= inst[0].cycle) target += mon_period;
  wait_until_cycle(target);
endtask

// Take the comparison phase again from the first run after COMPARE_ENABLE is set, because
// the specification does not say whether the period restarts
task automatic mon_wait_run_start(int primary, int secondary, string name);
  logic [31:0] status;
  longint enable_cycle;
  enable_cycle = inst[0].cycle;
  status = 0;
  while (status[31:16] == 0 && inst[0].cycle < enable_cycle + 4 * mon_period) apb_read(0, R_MON_STATUS, status);
  mon_phase_cycle = inst[0].cycle;
  $display("mon: %s: first run %0d cycles after COMPARE_ENABLE was set (period %0d)", name,
           mon_phase_cycle - enable_cycle, mon_period);
  if (status[31:16] != 1) begin
    inst[0].error($sformatf("%s: run %0d after COMPARE_ENABLE was set again, expected 1", name, status[31:16]));
  end
  mon_model.compare(domain_now(primary) - domain_now(secondary), 0);
  mon_stepped = 0;
  mon_phase_cycle -= mon_period;
endtask

// Apply the comparison just made to the model and check the registers
task automatic mon_check_period(int primary, int secondary, string what);
  atw_fine_t diff;
  logic [31:0] status;
  logic [31:0] reg_diff;
  logic [31:0] faults;
  logic [31:0] irq_status;
  bit skipped;
  int skipped_before;
  string note;
  mon_mid_period();
  diff = domain_now(primary) - domain_now(secondary);
  skipped_before = mon_model.skipped;
  mon_model.compare(diff, mon_stepped);
  skipped = mon_model.skipped != skipped_before;
  mon_stepped = 0;
  apb_read(0, R_MON_STATUS, status);
  apb_read(0, R_MON_DIFF, reg_diff);
  apb_read(0, R_MON_FAULTS, faults);
  apb_read(0, IRQ_STATUS, irq_status);
  mon_checks++;
  note = skipped ? " (skipped)" : "";
  $display("mon: %s: difference %0.3f ns%s, MON_DIFF %0d, run %0d (model %0d), ACTIVE %0b (%0b), FAULT %0b (%0b), MON_FAULTS %0d (%0d)",
           what, fine_to_ns(diff), note, int'(reg_diff), status[31:16], mon_model.run,
           status[1], mon_model.active, status[0], mon_model.fault, faults, mon_model.faults);
  if (status[31:16] != 16'(mon_model.run) || status[1] != mon_model.active || status[0] != mon_model.fault) begin
    inst[0].error($sformatf("%s: MON_STATUS %h, model run %0d ACTIVE %0b FAULT %0b", what, status, mon_model.run,
                            mon_model.active, mon_model.fault));
  end
  if (faults != 32'(mon_model.faults)) inst[0].error($sformatf("%s: MON_FAULTS %0d, model %0d", what, faults, mon_model.faults));
  if (!skipped && int'(reg_diff) != int'(fine_to_whole_ns(diff))) begin
    inst[0].error($sformatf("%s: MON_DIFF %0d ns, measured %0.3f ns", what, int'(reg_diff), fine_to_ns(diff)));
  end
  if (mon_model.fault && !irq_status[`ATW_IRQ_MON_FAULT]) inst[0].error($sformatf("%s: IRQ bit 4 not set with the fault", what));
endtask

task automatic mon_step(int d, longint ns);
  domain_command(d, CMD_STEP, 0, ns, 0);
  mon_stepped = 1;
endtask

task automatic mon_periods(int count, int primary, int secondary, string what);
  for (int n = 0; n < count; n++) mon_check_period(primary, secondary, what);
endtask

// Start comparing a pair with a threshold and persistence
task automatic mon_compare_pair(int primary, int secondary, int threshold_ns, int persist);
  apb_write(0, R_MON_CFG, 0);
  apb_write(0, R_MON_PRIMARY, primary);
  apb_write(0, R_MON_SECONDARY, secondary);
  apb_write(0, R_MON_THRESHOLD, threshold_ns);
  apb_write(0, R_MON_PERSIST, persist);
  apb_write(0, R_MON_PERIOD, 32'(mon_period));
  apb_write(0, R_MON_FAULTS, 0);
  apb_write(0, R_MON_STATUS, 32'h1);
  apb_write(0, IRQ_STATUS, 32'hFFFF_FFFF);
  mon_model = new();
  mon_model.configure(threshold_ns, persist);
  apb_write(0, R_MON_CFG, 32'h1);
  mon_learn_phase();
  mon_stepped = 0;
  mon_model.skip_next = 0;
endtask

// Domains primary and secondary: constant offsets against threshold and persistence
task automatic mon_pair_sequence(int primary, int secondary, int threshold_ns, int persist, int sign, string name);
  logic [31:0] compares_before;
  logic [31:0] compares_after;
  $display("mon: %s, domain %0d against domain %0d, threshold %0d ns, persistence %0d", name, primary, secondary,
           threshold_ns, persist);
  mon_compare_pair(primary, secondary, threshold_ns, persist);
  mon_periods(2, primary, secondary, {name, " equal clocks"});

  // Beyond the threshold by 10 ns: the step comparison is skipped, then the run builds
  mon_step(sign > 0 ? primary : secondary, threshold_ns + 10);
  mon_periods(persist + 2, primary, secondary, {name, " beyond"});

  // Exactly at the threshold is clean and ends the run, FAULT stays
  mon_step(sign > 0 ? secondary : primary, 10);
  mon_periods(2, primary, secondary, {name, " at the threshold"});
  apb_write(0, R_MON_STATUS, 32'h1);
  mon_model.clear_fault();
  mon_periods(1, primary, secondary, {name, " after FAULT cleared"});

  // Beyond again, with a step of the other clock inside the run
  mon_step(sign > 0 ? secondary : primary, -30);
  mon_periods(2, primary, secondary, {name, " beyond again"});
  mon_step(sign > 0 ? primary : secondary, 5);
  mon_periods(persist + 1, primary, secondary, {name, " step inside the run"});

  // A domain reset clears the run and skips the next comparison
  apb_write(0, DOM_RESET, 32'(1 << secondary));
  wait_cycles(0, 10);
  apb_write(0, DOM_RESET, 0);
  mon_model.restart();
  mon_periods(3, primary, secondary, {name, " after domain reset"});

  // Clearing COMPARE_ENABLE stops the comparisons
  apb_write(0, R_MON_CFG, 0);
  mon_model.restart();
  apb_read(0, R_MON_COMPARES, compares_before);
  wait_cycles(0, int'(3 * mon_period));
  apb_read(0, R_MON_COMPARES, compares_after);
  if (compares_after != compares_before) inst[0].error($sformatf("%s: %0d comparisons with COMPARE_ENABLE clear", name,
                                                               compares_after - compares_before));
  apb_write(0, R_MON_CFG, 32'h1);
  mon_wait_run_start(primary, secondary, name);
  mon_periods(2, primary, secondary, {name, " enabled again"});

  // Back within the threshold
  mon_step(sign > 0 ? secondary : primary, threshold_ns + 15);
  mon_periods(2, primary, secondary, {name, " within"});
  apb_write(0, R_MON_CFG, 0);
endtask

// ------------------------------------------------------------------
// 1PPS

longint pps_sum;
int pps_count;
int pps_edges;
int pps_averages;
real pps_lag_min;
real pps_lag_max;

// One rising edge at a random point of a cycle, the offset it must give
task automatic pps_edge(int d, int log_avg);
  longint c0;
  atw_fine_t t_edge;
  atw_fine_t sampled;
  real pin_delay;
  real lag;
  longint ns;
  longint offset;
  logic [31:0] last;
  logic [31:0] mean;
  logic [31:0] edges;
  logic [31:0] averages;
  wait_cycles(0, 1);
  c0 = inst[0].cycle;
  pin_delay = 0.5 + 5.0 * urand();
  wait_ns(pin_delay);
  t_edge = inst[0].tod_fine(d) + ns_to_fine(12.5 * (now_ns() - inst[0].edge_ns) / inst[0].period_ns);
  inst[0].vif.pps_in = 1;

  // The value taken is the time shown in cycle c0 + 2
  wait_until_cycle(c0 + 2);
  wait_cycles(0, 1);
  sampled = monio_tod[d][hist_slot(c0 + 2)];
  ns = fine_to_whole_ns(sampled) % 1_000_000_000;
  offset = atw_pps_offset(ns);
  lag = fine_to_ns(sampled - t_edge);
  if (lag < pps_lag_min) pps_lag_min = lag;
  if (lag > pps_lag_max) pps_lag_max = lag;
  pps_sum += offset;
  pps_count++;
  pps_edges++;
  wait_cycles(0, 40);
  inst[0].vif.pps_in = 0;
  apb_read(0, R_PPS_LAST, last);
  if (int'(last) != int'(offset)) begin
    inst[0].error($sformatf("PPS_LAST %0d ns, expected %0d ns (domain %0d nanoseconds %0d)", int'(last), offset, d, ns));
  end
  if (pps_count == (1 << log_avg)) begin
    longint expected;
    expected = atw_pps_mean(pps_sum, log_avg);
    pps_averages++;
    apb_read(0, R_PPS_OFFSET, mean);
    $display("mon: 1PPS mean of %0d edges %0d ns (model %0d)", pps_count, int'(mean), expected);
    if (int'(mean) != int'(expected)) inst[0].error($sformatf("PPS_OFFSET %0d ns, expected %0d ns", int'(mean), expected));
    pps_sum = 0;
    pps_count = 0;
  end
  apb_read(0, R_PPS_EDGES, edges);
  apb_read(0, R_PPS_AVERAGES, averages);
  if (edges != pps_edges || averages != pps_averages) begin
    inst[0].error($sformatf("PPS_EDGES %0d and PPS_AVERAGES %0d, expected %0d and %0d", edges, averages, pps_edges,
                            pps_averages));
  end
  wait_cycles(0, 300 + $urandom_range(100));
endtask

task automatic pps_sequence();
  localparam int PPS_DOM = 2;
  $display("mon: 1PPS on domain %0d", PPS_DOM);
  pps_sum = 0;
  pps_count = 0;
  pps_edges = 0;
  pps_averages = 0;
  pps_lag_min = 1.0e9;
  pps_lag_max = -1.0e9;
  inst[0].vif.pps_in = 0;

  // Domain 2 a few microseconds count_before a whole second
  domain_command(PPS_DOM, CMD_LOAD, 7, 1_000_000_000 - 4000, $urandom);
  apb_write(0, R_PPS_DOMAIN, PPS_DOM);
  apb_write(0, R_PPS_AVG, 2);
  apb_write(0, R_PPS_EDGES, 0);
  apb_write(0, R_PPS_AVERAGES, 0);
  wait_cycles(0, 20);
  apb_write(0, R_MON_CFG, 32'h2);

  // Three full sets of four, across the second
  for (int n = 0; n < 12; n++) pps_edge(PPS_DOM, 2);

  // A step discards the partial set
  pps_edge(PPS_DOM, 2);
  pps_edge(PPS_DOM, 2);
  domain_command(PPS_DOM, CMD_STEP, 0, 1000, 0);
  wait_cycles(0, 20);
  pps_sum = 0;
  pps_count = 0;
  for (int n = 0; n < 4; n++) pps_edge(PPS_DOM, 2);

  // One edge per mean, and a write of PPS_AVG discards nothing afterwards
  apb_write(0, R_PPS_AVG, 0);
  pps_sum = 0;
  pps_count = 0;
  for (int n = 0; n < 3; n++) pps_edge(PPS_DOM, 0);

  // Eight edges per mean
  apb_write(0, R_PPS_AVG, 3);
  for (int n = 0; n < 8; n++) pps_edge(PPS_DOM, 3);
  $display("mon: 1PPS %0d edges, %0d means, lag behind the pin %0.2f to %0.2f ns", pps_edges, pps_averages,
           pps_lag_min, pps_lag_max);
  if (pps_lag_min < 12.5 || pps_lag_max > 25.0) inst[0].error("1PPS lag outside 12.5 ns to 25 ns");
  apb_write(0, R_MON_CFG, 0);
endtask

// ------------------------------------------------------------------
// max|TE| of each domain against the testbench measurement

task automatic max_te_check(string what, real tolerance_ns);
  logic [31:0] low;
  logic [31:0] high;
  real reg_te;
  for (int d = 0; d < ND; d++) begin
    apb_read(0, MAX_TE_LO(d), low);
    apb_read(0, MAX_TE_HI(d), high);
    reg_te = real'(longint'({high, low})) / 65536.0;
    if (d == 0) begin
      $display("mon: %s: MAX_TE(0) %0.3f ns, testbench max|TE| %0.3f ns over %0d samples", what, reg_te, inst[0].te_max,
               inst[0].te_samples);
      if (reg_te > inst[0].te_max + tolerance_ns || reg_te < inst[0].te_max - tolerance_ns) begin
        inst[0].error($sformatf("%s: MAX_TE(0) %0.3f ns, testbench %0.3f ns (tolerance %0.1f ns)", what, reg_te,
                                inst[0].te_max, tolerance_ns));
      end
    end else if ({high, low} != 0) begin
      inst[0].error($sformatf("%s: MAX_TE(%0d) %0.3f ns for a domain without samples", what, d, reg_te));
    end
  end
endtask

task automatic test_mon();
  localparam real JUMP_NS = 300.0;
  bit locked;
  start_watchdog(4_000_000);
  hops = 1;
  build_line(1, 100.0);
  gm.enabled = 0;
  gm.set_timescale(PTP_EPOCH_SEC + 48'($urandom_range(1000)), real'($urandom_range(999_999_999)));
  set_oscillator(gm.osc, 90.0, 100.0);
  set_oscillator(partner.osc, 90.0, 100.0);
  set_oscillator(inst[0].osc, 90.0, 100.0);
  power_up(1);
  configure(0);
  for (int d = 1; d < ND; d++) apb_write(0, DOM_CFG(d), dom_cfg_value(1, d));
  apb_write(0, IRQ_ENABLE, 32'h1 << `ATW_IRQ_MON_FAULT);
  fork
    monio_record();
  join_none
  gm.run();
  partner.run();
  wait_cycles(0, 100);
  mon_period = 2000;
  mon_checks = 0;

  // Global Time against its secondary, then the Working Clock against its own
  mon_pair_sequence(0, 1, 50, 8, 1, "Global Time");
  mon_pair_sequence(2, 3, 100, 3, -1, "Working Clock");
  if (mon_checks < 40) inst[0].error($sformatf("only %0d monitor checks", mon_checks));

  pps_sequence();

  // Lock domain 0 to the grandmaster, then a 300 ns jump of the grandmaster
  $display("mon: max|TE| of domain 0 against the grandmaster");
  gm.enabled = 1;
  wait_lock(1, 300, locked);
  if (!locked) finish(1);
  wait_ns(20.0 * SYNC_NS);
  for (int d = 0; d < ND; d++) apb_write(0, MAX_TE_LO(d), 0);
  inst[0].start_te(0.0);
  wait_ns(30.0 * SYNC_NS);
  max_te_check("locked", 1.5);
  gm.osc.base += ns_to_fine(JUMP_NS);
  $display("mon: grandmaster time jumps by %0.0f ns", JUMP_NS);
  wait_ns(30.0 * SYNC_NS);
  max_te_check("after the jump", 3.0);
  if (inst[0].te_max < JUMP_NS - 20.0) inst[0].error($sformatf("testbench max|TE| %0.2f ns does not show the jump", inst[0].te_max));
  finish(1);
endtask
