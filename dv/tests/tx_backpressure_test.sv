// One-step and transit edits under PHY TX backpressure

bit backpressure_on;
int backpressure_stalls;

// Hold PHY TX ready low in random runs and count the stalls inside frames
task automatic backpressure_pattern(int p);
  int levels[5] = '{0, 25, 60, 90, 100};
  int run;
  run = 0;
  backpressure_stalls = 0;
  while (backpressure_on) begin
    if (run == 0) begin
      inst[0].tx_stall_pct[p] = levels[$urandom_range(4)];
      run = $urandom_range(60, 1);
    end
    run--;
    wait_cycles(0, 1);
    #1;
    if (inst[0].vif.phy_tx_valid[p] === 1'b1 && inst[0].vif.phy_tx_ready[p] !== 1'b1) backpressure_stalls++;
  end
  inst[0].tx_stall_pct[p] = 0;
endtask

task automatic test_tx_backpressure();
  localparam int P = 1;
  int relay_checked;
  if (ND < 2) fail("tx_backpressure needs two domains");
  start_watchdog(4_000_000);
  hops = 1;
  onestep_clear_counts();
  tc_checked = 0;
  tc_edited = 0;
  tc_unchanged = 0;
  tc_failed = 0;
  tc_serial = 0;
  build_line(1, 100.0);
  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  gm.two_step = 0;
  gm.one_step_resp = 1;
  gm.initiate_pdelay = 1;
  gm.osc.set_freq_ppm(50.0);
  inst[0].osc.set_freq_ppm(-50.0);
  for (int d = 0; d < ND; d++) inst[0].steps_allowed[d] = 100;
  power_up(1);
  configure(0);
  inst[0].transit_src_mac = TC_SRC_MAC;
  onestep_configure(0, 0, 1, 1, 0);
  onestep_configure(0, P, 1, 1, 1);
  fork
    onestep_monitor(0);
    onestep_signal(partner, ANNOUNCE_NS, 2);
  join_none
  gm.run();
  partner.run();
  wait_capable(P, PDELAY_NS / 2.0, "tx_backpressure");

  // Domain 1 grandmaster near the PTP epoch, domain 0 relayed from port 0
  apb_write(0, SET_FRAC(1), 0);
  apb_write(0, SET_NS(1), 999_999_000);
  apb_write(0, SET_SEC_LO(1), PTP_EPOCH_SEC[31:0]);
  apb_write(0, SET_SEC_HI(1), 32'(PTP_EPOCH_SEC[47:32]));
  apb_write(0, CMD(1), CMD_LOAD);

  // Register domain 1 as an own grandmaster domain before its first Sync. Port 1
  // sends it two-step until the partner's domain 1 Signaling sets oneStepTxOper,
  // and those Follow_Ups carry the domain time, not a relayed origin.
  inst[0].gm_domain_index[8'd1] = 1;
  onestep_grandmaster(1);
  $display("tx_backpressure: domain 1 grandmaster from %0.1f ns", now_ns());
  tc_cfg[P] = 2'd3;
  apb_write(0, PORT_REG(P, TC_CFG), 3);
  wait_ns(20.0 * SYNC_NS);

  // Transit rounds while ready drops before and inside frames
  $display("tx_backpressure: PHY TX stalls from %0.1f ns, %0d grandmaster Follow_Ups checked before",
           now_ns(), inst[0].gm_fu_checked);
  onestep_strict = 1;
  backpressure_on = 1;
  fork
    backpressure_pattern(P);
  join_none
  for (int round = 0; round < 6; round++) begin
    tc_round(P);
    wait_ns(8.0 * SYNC_NS);
    $display("tx_backpressure: round %0d, %0d stalled beats, one-step Syncs checked %0d (grandmaster %0d), Pdelay_Resp %0d, transit %0d edited",
             round, backpressure_stalls, onestep_sync_checked[0], onestep_gm_checked[0],
             onestep_resp_checked[0], tc_edited);
  end
  wait_mac_idle(0, P, 2.0e6);
  wait_ns(5000.0);
  backpressure_on = 0;
  wait_cycles(0, 2);

  // Every edit counted and none away from the model
  onestep_show_oper(0, 0);
  onestep_show_oper(0, 1);
  relay_checked = onestep_sync_checked[0] - onestep_gm_checked[0];
  $display("tx_backpressure: two-step grandmaster Follow_Ups checked %0d, failed %0d; relayed Follow_Ups checked %0d, from no accepted pair %0d",
           inst[0].gm_fu_checked, inst[0].gm_fu_failed, inst[0].relay_checked, inst[0].relay_unknown);
  $display("tx_backpressure: %0d stalled beats; one-step Syncs relayed %0d, grandmaster %0d, failed %0d; one-step Pdelay_Resp %0d, failed %0d; transit %0d checked, %0d edited, %0d failed",
           backpressure_stalls, relay_checked, onestep_gm_checked[0], onestep_sync_failed[0],
           onestep_resp_checked[0], onestep_resp_failed[0], tc_checked, tc_edited, tc_failed);
  if (backpressure_stalls < 1000) inst[0].error($sformatf("only %0d stalled beats", backpressure_stalls));
  if (relay_checked < 40) inst[0].error($sformatf("only %0d relayed one-step Syncs checked", relay_checked));
  if (onestep_gm_checked[0] < 40) inst[0].error($sformatf("only %0d grandmaster one-step Syncs checked", onestep_gm_checked[0]));
  if (onestep_resp_checked[0] < 5) inst[0].error($sformatf("only %0d one-step Pdelay_Resp checked", onestep_resp_checked[0]));
  if (tc_edited < 100) inst[0].error($sformatf("only %0d edited transit frames checked", tc_edited));
  if (tc_sent[P].size() != 0) inst[0].error($sformatf("%0d transit frames did not leave port %0d", tc_sent[P].size(), P));
  finish(1);
endtask
