// Links with delayAsymmetry

task automatic test_asymmetry();
  real asymmetry_ns[5] = '{35.0, -20.0, 25.0, -30.0, 15.0};
  bit locked;
  if (hops > 4) fail($sformatf("asymmetry sets link asymmetries for up to 4 hops, not %0d", hops));
  start_watchdog(5_000_000);
  build_line(hops, 100.0);
  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  set_oscillator(gm.osc, 90.0, 0.0);
  set_oscillator(partner.osc, 90.0, 0.0);

  // Set the true link asymmetry and the matching register of each port
  for (int l = 0; l <= hops; l++) link[l].set_delay(100.0, asymmetry_ns[l]);
  for (int i = 0; i < hops; i++) begin
    set_oscillator(inst[i].osc, 90.0, 0.0);
    inst[i].steps_allowed[0] = 100;
    inst[i].asymmetry[0] = atw_ivl_t'(longint'(asymmetry_ns[i] * 65536.0));
    inst[i].asymmetry[1] = atw_ivl_t'(longint'(-asymmetry_ns[i+1] * 65536.0));
    $display("asymmetry: hop %0d upstream link asymmetry %0.1f ns, oscillator %0.2f ppm", i + 1,
             asymmetry_ns[i], inst[i].osc.ppm);
  end
  power_up(hops);
  for (int i = 0; i < hops; i++) configure(i);
  gm.run();
  partner.run();

  // Lock, then measure time error and relayed corrections
  wait_lock(hops, 300, locked);
  if (!locked) finish(hops);
  wait_ns(20.0 * SYNC_NS);
  for (int i = 0; i < hops; i++) begin
    inst[i].steps_allowed[0] = inst[i].steps_seen[0];
    inst[i].start_te(15.0 * real'(i + 1));
  end
  wait_ns(50.0 * SYNC_NS);
  for (int i = 0; i < hops; i++) begin
    $display("asymmetry: hop %0d max|TE| %0.2f ns over 50 Syncs (limit %0.1f ns, %0d samples, mean %0.2f ns), relayed %0d checked %0d failed",
             i + 1, inst[i].te_max, 15.0 * real'(i + 1), inst[i].te_samples,
             (inst[i].te_samples > 0) ? inst[i].te_sum / real'(inst[i].te_samples) : 0.0,
             inst[i].relay_checked, inst[i].relay_failed);
    if (inst[i].te_samples == 0) inst[i].error("no time error samples");
    if (inst[i].relay_checked < 50) inst[i].error($sformatf("only %0d relayed Follow_Ups checked", inst[i].relay_checked));
  end
  finish(hops);
endtask
