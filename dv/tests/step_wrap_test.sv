// Sync pair across APB steps that bring the 4-bit step epoch round

task automatic test_step_wrap();
  int cases[5] = '{1, 15, 16, 17, 32};
  start_watchdog(1_500_000);
  swr_setup(1);

  // Pairs whose Follow_Up comes 4,000 cycles after the Sync, with the steps in between
  foreach (cases[k]) begin
    rel_after_tick(2000);
    swr_case(real'(SWR_FU_LATE_CYCLES) * 12.5, SWR_STEPS_AFTER_EOF, cases[k],
             $sformatf("%0d steps between Sync and Follow_Up", cases[k]));
  end
  $display("step_wrap: %0d normal pairs checked against the model", swr_pairs_checked);
  if (swr_pairs_checked != 1 + $size(cases)) inst[0].error("not every normal pair was checked");
  finish(1);
endtask
