// Pairing model findings at the top level

localparam int FINDING_ROUNDS = 3;

// The neighbour restarts between a Sync and its Follow_Up, so its next Sync
// repeats the sequenceId and its Follow_Up must not complete the old Sync
task automatic test_restart_mid_pair();
  atw_storm_pkg::atw_storm_gm restart_gm;
  atw_storm_pkg::atw_storm control;
  logic [31:0] stale[2];
  logic [31:0] no_match[2];
  logic [31:0] expired[2];
  bit locked;
  bit domains[ND];
  int waited;

  start_watchdog(5_000_000);
  robust_reset_counts();
  build_line(1, 100.0);
  storm_nodes(1);
  control = storm_gm_side;
  control.corrupt_pct = 0;
  control.sync_delay_pct = 0;
  control.resp_delay_pct = 0;
  control.active = 1;
  void'($cast(restart_gm, gm));
  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  gm.osc.set_freq_ppm(30.0);
  set_oscillator(inst[0].osc, 60.0, 0.0);
  inst[0].steps_allowed[0] = 100;
  robust_gm[0] = gm;
  power_up(1);
  configure(0);
  robust_rx_cfg.enable[0] = 1;
  robust_rx_cfg.domain_num[0] = 0;
  robust_watch(1);
  gm.run();
  partner.run();
  foreach (domains[d]) domains[d] = (d == 0);
  robust_wait_lock(1, domains, 300, locked, waited);
  if (!locked) finish(1);
  wait_ns(10.0 * SYNC_NS);
  inst[0].steps_allowed[0] = inst[0].steps_seen[0];

  // Mark each new Follow_Up of a restarted neighbour before it can be relayed
  fork
    begin
      int copied;
      copied = 0;
      forever begin
        wait_ns(200.0);
        while (copied < control.restart_origins.size()) begin
          robust_poisoned[control.restart_origins[copied]] = control.restart_origins[copied];
          copied++;
        end
      end
    end
  join_none

  // Restart after a Sync, once per round
  apb_read(0, SYNC_DISCARD_STALE(0), stale[0]);
  apb_read(0, SYNC_FU_NO_MATCH(0), no_match[0]);
  apb_read(0, SYNC_REG(0, 'h34), expired[0]);
  for (int round = 0; round < FINDING_ROUNDS; round++) begin
    control.restarts = 1;
    wait_ns(15.0 * SYNC_NS);
    $display("restart_mid_pair: round %0d, repeated sequenceId %0d", round + 1, control.restart_seq);
  end
  apb_read(0, SYNC_DISCARD_STALE(0), stale[1]);
  apb_read(0, SYNC_FU_NO_MATCH(0), no_match[1]);
  apb_read(0, SYNC_REG(0, 'h34), expired[1]);

  // The repeated Sync is stale, the old one expires and the new Follow_Up matches nothing
  $display("restart_mid_pair: DISCARD_STALE +%0d, FU_TIMEOUT +%0d, FU_NO_MATCH +%0d for %0d restarts",
           stale[1] - stale[0], expired[1] - expired[0], no_match[1] - no_match[0], FINDING_ROUNDS);
  if (stale[1] - stale[0] != FINDING_ROUNDS) inst[0].error("repeated Syncs not counted as stale");
  if (expired[1] - expired[0] != FINDING_ROUNDS) inst[0].error("pending Syncs not expired");
  if (no_match[1] - no_match[0] != FINDING_ROUNDS) inst[0].error("Follow_Ups of the repeated Syncs not counted in FU_NO_MATCH");
  if (control.restart_origins.size() != FINDING_ROUNDS) inst[0].error("the restarts did not take place");
  wait_ns(5.0 * SYNC_NS);
  $display("restart_mid_pair: servo samples checked %0d, unexplained %0d, relayed Follow_Ups checked %0d, relays of a restarted pair %0d",
           robust_smp_checked[0], robust_smp_unexplained, inst[0].relay_checked, robust_poison_relays);
  if (robust_smp_checked[0] == 0) inst[0].error("no servo sample checked");
  finish(1);
endtask

// A repeated Pdelay_Req is ignored, and a request with the same sequenceId
// from another port is answered
task automatic test_pdelay_repeat();
  logic [31:0] repeats[2];
  logic [31:0] received[2];
  atw_msg_t request;
  atw_node other;
  string key;
  string other_key;
  logic [15:0] seq;
  real depart;
  real limit;

  start_watchdog(4_000_000);
  robust_reset_counts();
  build_line(1, 100.0);
  power_up(1);
  configure(0);
  robust_watch(1);
  gm.run();
  partner.run();
  wait_ns(4.0 * PDELAY_NS);
  other = new("other", 64'h00_1B_19_FF_FE_00_00_C0);
  other.tx_wire = partner.tx_wire;
  apb_read(0, PD_PORT(1, 'h34), repeats[0]);
  apb_read(0, PD_PORT(1, 'h24), received[0]);

  for (int round = 0; round < FINDING_ROUNDS; round++) begin
    // Wait until the partner's next request has been answered
    seq = partner.pd_seq;
    limit = now_ns() + 2.0 * PDELAY_NS;
    while (partner.pd_seq == seq && now_ns() < limit) wait_ns(1000.0);
    seq = partner.pd_seq;
    key = robust_key(0, 1, seq, partner.port_id());
    while (!robust_answers.exists(key) && now_ns() < limit) wait_ns(1000.0);
    if (!robust_answers.exists(key)) begin
      inst[0].error($sformatf("Pdelay_Req seq %0d of the partner not answered", seq));
      continue;
    end
    wait_ns(5000.0);

    // The same request again, then one from another port with the same sequenceId
    request = partner.new_msg(`ATW_MSG_PDELAY_REQ);
    request.seq = seq;
    partner.send_raw(partner.frame_of(request), 0, 0.0, depart);
    wait_ns(20000.0);
    request = other.new_msg(`ATW_MSG_PDELAY_REQ);
    request.seq = seq;
    other.send_raw(other.frame_of(request), 0, 0.0, depart);
    other_key = robust_key(0, 1, seq, other.port_id());
    wait_ns(20000.0);
    $display("pdelay_repeat: round %0d seq %0d answered %0d times to the partner, %0d times to the other port",
             round + 1, seq, robust_answers[key], robust_answers.exists(other_key) ? robust_answers[other_key] : 0);
    if (!robust_answers.exists(other_key)) inst[0].error($sformatf("request seq %0d of another port not answered", seq));
  end
  wait_ns(2.0 * PDELAY_NS);
  apb_read(0, PD_PORT(1, 'h34), repeats[1]);
  apb_read(0, PD_PORT(1, 'h24), received[1]);
  $display("pdelay_repeat: REQ_REPEAT +%0d for %0d repeated requests, RX_REQ +%0d, answered twice %0d, Pdelay_Resp checked %0d, Pdelay_Resp_Follow_Up checked %0d, mis-paired %0d",
           repeats[1] - repeats[0], FINDING_ROUNDS, received[1] - received[0], robust_twice_answered,
           robust_resp_checked, robust_rfu_checked, robust_mispaired);
  if (repeats[1] - repeats[0] != FINDING_ROUNDS) inst[0].error("REQ_REPEAT does not count the repeated requests");
  if (robust_resp_checked == 0 || robust_rfu_checked == 0) inst[0].error("no responder pairing checked");
  if (partner.pd_checked == 0) inst[0].error("the partner completed no exchange");
  finish(1);
endtask
