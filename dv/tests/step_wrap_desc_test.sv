// Items that wait across sixteen step or domain reset epochs

// Case 3: a comparison across count steps of the primary is skipped
task automatic swd_monitor_case(int count);
  string label;
  logic [31:0] compares_before;
  logic [31:0] compares_after;
  longint next_compare;
  label = $sformatf("%0d steps between comparisons", count);
  $display("step_wrap_desc: monitor, %s", label);
  apb_write(0, SET_FRAC(1), 0);
  apb_write(0, SET_NS(1), 32'(int'(SWR_STEP_NS)));
  apb_write(0, SET_SEC_LO(1), 0);
  apb_write(0, SET_SEC_HI(1), 0);
  mon_compare_pair(1, 2, 50, 3);
  mon_periods(2, 1, 2, {label, " before"});

  // Steps right after the check, all before the next comparison
  next_compare = mon_phase_cycle;
  while (next_compare <= inst[0].cycle) next_compare += mon_period;
  apb_read(0, R_MON_COMPARES, compares_before);
  swr_steps(1, count, 0, label);
  mon_stepped = 1;
  $display("step_wrap_desc: %s: steps done at cycle %0d, next comparison near cycle %0d", label, inst[0].cycle,
           next_compare);
  if (inst[0].cycle + 20 >= next_compare) inst[0].error($sformatf("%s: the steps ran into the comparison", label));
  mon_check_period(1, 2, {label, " across the steps"});
  apb_read(0, R_MON_COMPARES, compares_after);
  $display("step_wrap_desc: %s: MON_COMPARES +%0d across the steps, expected +0", label, compares_after - compares_before);
  if (compares_after != compares_before) begin
    inst[0].error($sformatf("%s: MON_COMPARES +%0d across the steps, expected +0 (skipped)", label,
                            compares_after - compares_before));
  end

  // The difference is now beyond the threshold, so the run builds to FAULT
  compares_before = compares_after;
  mon_periods(4, 1, 2, {label, " after"});
  apb_read(0, R_MON_COMPARES, compares_after);
  if (compares_after - compares_before != 4) begin
    inst[0].error($sformatf("%s: MON_COMPARES +%0d over 4 periods", label, compares_after - compares_before));
  end

  // Step back
  mon_step(1, -1000 * longint'(count));
  mon_periods(2, 1, 2, {label, " stepped back"});
  apb_write(0, R_MON_CFG, 0);
endtask

task automatic test_step_wrap_desc();
  int cases[3] = '{1, 16, 17};
  start_watchdog(1_500_000);
  swr_setup(0);
  inst[0].steps_allowed[1] = 1000;
  for (int d = 1; d < 3; d++) apb_write(0, DOM_CFG(d), dom_cfg_value(1, d));
  fork
    monio_record();
  join_none

  // Case 1, steps while the Sync is received
  foreach (cases[k]) swr_case(4000.0, SWR_STEPS_FROM_SOF, cases[k], $sformatf("%0d APB steps during the Sync", cases[k]));

  // Case 2, domain resets while the Sync is received
  foreach (cases[k]) begin
    swr_case(4000.0, SWR_RESETS_FROM_SOF, cases[k], $sformatf("%0d domain resets during the Sync", cases[k]));
  end
  $display("step_wrap_desc: %0d normal pairs checked against the model", swr_pairs_checked);
  if (swr_pairs_checked != 1 + 2 * $size(cases)) inst[0].error("not every normal pair was checked");

  // Case 3, monitor of domains 1 and 2 across steps of domain 1
  mon_period = 4000;
  mon_checks = 0;
  foreach (cases[k]) swd_monitor_case(cases[k]);
  if (mon_checks != 9 * $size(cases)) inst[0].error($sformatf("%0d monitor checks", mon_checks));
  finish(1);
endtask
