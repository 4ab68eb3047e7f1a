// Frame storm on a line of instances

// The clean and the storm phase are equally long, because the maximum of a
// longer run is larger even without a storm
localparam int STORM_SYNCS = 300;
localparam int STORM_WINDOW_SYNCS = 50;
localparam int STORM_DRAIN_SYNCS = 6;
localparam int STORM_SERVO_WINDOW = 3;
localparam int STORM_SERVO_GATE_NS = 100;

// Least progress of every engine in each window of STORM_WINDOW_SYNCS intervals
localparam int STORM_MIN_RELAYED = 25;
localparam int STORM_MIN_PDELAY = 2;
localparam int STORM_MIN_ANNOUNCE = 3;
localparam int STORM_MIN_RESPONSES = 2;

// Trace of every new maximum beyond the clean figure
localparam int STORM_TRACE_SYNCS = 4;
localparam int STORM_TRACE_LIMIT = 20;
localparam real STORM_TRACE_STEP_NS = 0.05;

atw_storm_pkg::atw_storm storm_gm_side;
atw_storm_pkg::atw_storm storm_tail_side;
atw_storm_hold_pkg::atw_storm_hold storm_gm_held;
atw_storm_hold_pkg::atw_storm_hold storm_tail_held;
int storm_syncs;
bit storm_tracing;
real storm_phase_ns;

// Replace the grandmaster and the partner by ones that can spoil their frames
task automatic storm_nodes(int count);
  atw_storm_hold_pkg::atw_storm_hold_gm new_gm;
  atw_storm_hold_pkg::atw_storm_hold_partner new_partner;
  new_gm = new("gm", gm.clock_id);
  new_partner = new("partner", partner.clock_id);
  new_gm.sync_interval_ns = gm.sync_interval_ns;
  new_gm.announce_interval_ns = gm.announce_interval_ns;
  new_gm.log_sync = gm.log_sync;
  new_gm.log_announce = gm.log_announce;
  new_gm.pdelay_interval_ns = gm.pdelay_interval_ns;
  new_gm.tx_wire = gm.tx_wire;
  new_gm.rx_wire = gm.rx_wire;
  new_gm.link_mean_ns = gm.link_mean_ns;
  new_partner.pdelay_interval_ns = partner.pdelay_interval_ns;
  new_partner.tx_wire = partner.tx_wire;
  new_partner.rx_wire = partner.rx_wire;
  new_partner.link_mean_ns = partner.link_mean_ns;
  storm_gm_side = new("gm");
  storm_tail_side = new("partner");
  storm_tail_side.to_initiator = 1;
  new_gm.storm = storm_gm_side;
  new_partner.storm = storm_tail_side;
  new_gm.held.take_over(storm_gm_side);
  new_partner.held.take_over(storm_tail_side);
  storm_gm_held = new_gm.held;
  storm_tail_held = new_partner.held;
  gm = new_gm;
  partner = new_partner;
  for (int i = 0; i < count; i++) inst[i].gm = gm;
endtask

// Progress of every engine over one window
task automatic storm_progress(int count, int window_index, real clean_te[MAX_HOPS]);
  int relayed[MAX_HOPS];
  int announces[MAX_HOPS];
  int done[MAX_HOPS][2];
  int responses[MAX_HOPS][2];
  for (int i = 0; i < count; i++) begin
    relayed[i] = robust_fu_out[i][0];
    announces[i] = robust_ann_out[i];
    for (int p = 0; p < 2; p++) begin
      done[i][p] = robust_pd_done[i][p];
      responses[i][p] = robust_resp_out[i][p];
    end
  end
  wait_ns(real'(STORM_WINDOW_SYNCS) * SYNC_NS);
  for (int i = 0; i < count; i++) begin
    int moved_relayed;
    int moved_announces;
    moved_relayed = robust_fu_out[i][0] - relayed[i];
    moved_announces = robust_ann_out[i] - announces[i];
    $display("storm: window %0d hop %0d relayed %0d Follow_Ups, %0d Announces, peer delay done %0d/%0d, answered %0d/%0d",
             window_index, i + 1, moved_relayed, moved_announces, robust_pd_done[i][0] - done[i][0],
             robust_pd_done[i][1] - done[i][1], robust_resp_out[i][0] - responses[i][0],
             robust_resp_out[i][1] - responses[i][1]);
    $display("storm: window %0d of %0d, hop %0d storm max|TE| so far %0.2f ns over %0d samples (limit %0.2f ns)",
             window_index + 1, storm_syncs / STORM_WINDOW_SYNCS, i + 1, inst[i].te_max,
             inst[i].te_samples, 2.0 * clean_te[i]);
    if (moved_relayed < STORM_MIN_RELAYED) begin
      inst[i].error($sformatf("stalled: %0d Follow_Ups relayed in %0d Sync intervals, at least %0d expected",
                              moved_relayed, STORM_WINDOW_SYNCS, STORM_MIN_RELAYED));
    end
    if (moved_announces < STORM_MIN_ANNOUNCE) begin
      inst[i].error($sformatf("stalled: %0d Announces sent in %0d Sync intervals", moved_announces,
                              STORM_WINDOW_SYNCS));
    end
    for (int p = 0; p < 2; p++) begin
      if (robust_pd_done[i][p] - done[i][p] < STORM_MIN_PDELAY) begin
        inst[i].error($sformatf("stalled: port %0d completed %0d peer delay exchanges in %0d Sync intervals",
                                p, robust_pd_done[i][p] - done[i][p], STORM_WINDOW_SYNCS));
      end
      if (robust_resp_out[i][p] - responses[i][p] < STORM_MIN_RESPONSES) begin
        inst[i].error($sformatf("stalled: port %0d answered %0d Pdelay_Req in %0d Sync intervals",
                                p, robust_resp_out[i][p] - responses[i][p], STORM_WINDOW_SYNCS));
      end
    end
  end
endtask

// Compare one counter delta with its expected value
task automatic storm_expect(int i, string what, longint got, longint expected, ref int compared);
  compared++;
  $display("storm: hop %0d %-28s counter %0d, expected %0d%s", i + 1, what, got, expected,
           (got == expected) ? "" : "  MISMATCH");
  if (got != expected) inst[i].error($sformatf("%s counted %0d, expected %0d", what, got, expected));
endtask

// Events, samples and peer delay registers ahead of one new maximum
task automatic storm_trace_report(int i, real magnitude, string phase);
  real now;
  real since;
  int samples;
  int listed;
  logic [31:0] delay_low;
  logic [31:0] delay_high;
  logic [31:0] ratio;
  atw_storm_hold_pkg::atw_storm_hold sources[2];
  now = now_ns();
  since = now - real'(STORM_TRACE_SYNCS) * SYNC_NS;

  // Read the peer delay of the slave port before printing, so the blocks of
  // two hops do not interleave
  apb_read(i, MEAN_LINK_DELAY_LO(0), delay_low);
  apb_read(i, MEAN_LINK_DELAY_HI(0), delay_high);
  apb_read(i, NRR(0), ratio);
  $display("storm trace: hop %0d %s max|TE| %0.2f ns at %0.3f us, interval %0.2f of the phase (time error now %0.2f ns)",
           i + 1, phase, magnitude, now / 1000.0, (now - storm_phase_ns) / SYNC_NS, inst[i].te_last);

  // List the injected events of the last intervals
  sources[0] = storm_gm_held;
  sources[1] = storm_tail_held;
  listed = 0;
  for (int n = 0; n < 2; n++) begin
    if (sources[n] == null) continue;
    for (int e = 0; e < sources[n].events.size(); e++) begin
      atw_storm_hold_pkg::atw_storm_event_t entry;
      atw_storm_pkg::atw_storm_kind_e kind;
      entry = sources[n].events[e];
      kind = entry.kind;
      if (entry.planned_ns < since) continue;
      listed++;
      $display("storm trace:   %s %s seq %0d at interval %0.2f: %s%s", entry.node,
               atw_storm_hold_pkg::atw_msg_type_name(entry.msg_type), entry.seq,
               (entry.planned_ns - storm_phase_ns) / SYNC_NS,
               (kind == atw_storm_pkg::STORM_NONE) ? "good" : kind.name(),
               (entry.hold_ns > 0.0) ? $sformatf(", held %0.0f ns", entry.hold_ns) : "");
    end
  end
  if (listed == 0) $display("storm trace:   no event injected in the last %0d intervals", STORM_TRACE_SYNCS);

  // List the servo samples of the same intervals
  samples = 0;
  for (int k = 0; k < robust_smp_recent[i].size(); k++) begin
    robust_smp_entry_t entry;
    entry = robust_smp_recent[i][k];
    if (entry.taken_ns < since) continue;
    samples++;
    $display("storm trace:   sample at interval %0.2f offset %0.2f ns, time error %0.2f ns",
             (entry.taken_ns - storm_phase_ns) / SYNC_NS, entry.offset_ns, entry.te_ns);
  end
  $display("storm trace:   %0d servo samples in %0d intervals", samples, STORM_TRACE_SYNCS);

  $display("storm trace:   hop %0d port 0 meanLinkDelay %0.3f ns, neighborRateRatio %0.4f ppm", i + 1,
           real'(longint'({delay_high, delay_low})) / 65536.0, real'(int'(ratio)) / 2.0 ** 41 * 1.0e6);
endtask

// Trace every new maximum of one hop above a floor while tracing is on
task automatic storm_trace(int i, real floor, string phase);
  real reported;
  int count;
  reported = floor;
  count = 0;
  while (storm_tracing && count < STORM_TRACE_LIMIT) begin
    wait_ns(SYNC_NS / 16.0);
    if (storm_tracing && inst[i].te_max > reported + STORM_TRACE_STEP_NS) begin
      reported = inst[i].te_max;
      count++;
      storm_trace_report(i, reported, phase);

      // Skip the rest of a rising edge, so the limit covers separate excursions
      wait_ns(SYNC_NS);
      reported = inst[i].te_max;
    end
  end
endtask

// Start the trace of every hop for one phase
task automatic storm_trace_start(int count, real floor[MAX_HOPS], string phase);
  storm_tracing = 1;
  storm_phase_ns = now_ns();
  for (int i = 0; i < count; i++) begin
    fork
      automatic int index = i;
      automatic real level = floor[i];
      storm_trace(index, level, phase);
    join_none
  end
endtask

task automatic test_storm();
  bit locked;
  bit domains[ND];
  int waited;
  int compared;
  real clean_te[MAX_HOPS];
  real storm_te[MAX_HOPS];
  logic [31:0] rx_before[MAX_HOPS][2][ATW_RX_COUNTERS];
  logic [31:0] rx_after[MAX_HOPS][2][ATW_RX_COUNTERS];
  logic [31:0] sync_before[MAX_HOPS][2];
  logic [31:0] sync_after[MAX_HOPS][2];
  logic [31:0] steps_before[MAX_HOPS];
  logic [31:0] steps_after[MAX_HOPS];
  logic [31:0] outlier_before[MAX_HOPS][2];
  logic [31:0] outlier_after[MAX_HOPS][2];
  logic [31:0] multi_before[MAX_HOPS][2];
  logic [31:0] multi_after[MAX_HOPS][2];
  int model_outliers[MAX_HOPS][2];
  int pairing_stale[MAX_HOPS];
  int pairing_no_match[MAX_HOPS];
  int model_multi[MAX_HOPS][2];
  int rx_model_before[MAX_HOPS][2][10];
  int mispaired;
  real trace_floor[MAX_HOPS];
  bit trace_clean;

  // Phase length, shorter for a quick look
  if (!$value$plusargs("STORM_SYNCS=%d", storm_syncs)) storm_syncs = STORM_SYNCS;
  if (storm_syncs < STORM_WINDOW_SYNCS) storm_syncs = STORM_WINDOW_SYNCS;
  storm_syncs -= storm_syncs % STORM_WINDOW_SYNCS;
  trace_clean = $test$plusargs("STORM_TRACE_CLEAN");
  storm_tracing = 0;
  storm_gm_held = null;
  storm_tail_held = null;
  $display("storm: clean and storm phases of %0d Sync intervals each", storm_syncs);

  start_watchdog(longint'((400.0 + 2.0 * real'(storm_syncs)) * SYNC_NS / 12.5));
  robust_reset_counts();

  // Line, clocks and configuration of the clean chain test
  build_line(hops, 100.0);
  storm_nodes(hops);
  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  set_oscillator(gm.osc, 90.0, 100.0);
  set_oscillator(partner.osc, 90.0, 100.0);
  for (int i = 0; i < hops; i++) begin
    set_oscillator(inst[i].osc, 90.0, 100.0);
    inst[i].steps_allowed[0] = 100;
    $display("storm: hop %0d oscillator %0.2f ppm, drift %0.2f ppm/s", i + 1, inst[i].osc.ppm,
             inst[i].osc.drift);
  end
  robust_gm[0] = gm;

  // Start the monitors before reset release, because the instances answer each
  // other's Pdelay_Req while the later ones are still being configured
  robust_watch(hops);
  power_up(hops);
  for (int i = 0; i < hops; i++) begin
    configure(i);
    robust_servo_filter(i, 0, STORM_SERVO_WINDOW, STORM_SERVO_GATE_NS);
  end
  robust_rx_cfg.enable[0] = 1;
  robust_rx_cfg.domain_num[0] = 0;
  storm_gm_side.rx_cfg = robust_rx_cfg;
  storm_tail_side.rx_cfg = robust_rx_cfg;
  fork
    robust_follow_poison(gm, hops);
  join_none
  gm.run();
  partner.run();

  // Clean figure in the same run
  foreach (domains[d]) domains[d] = (d == 0);
  robust_wait_lock(hops, domains, 300, locked, waited);
  if (!locked) finish(hops);
  wait_ns(20.0 * SYNC_NS);
  for (int i = 0; i < hops; i++) begin
    inst[i].steps_allowed[0] = inst[i].steps_seen[0];
    inst[i].start_te(15.0 * real'(i + 1));
  end
  foreach (trace_floor[i]) trace_floor[i] = 0.0;
  if (trace_clean) storm_trace_start(hops, trace_floor, "clean");
  for (int n = 0; n < storm_syncs; n += STORM_WINDOW_SYNCS) begin
    wait_ns(real'(STORM_WINDOW_SYNCS) * SYNC_NS);
    for (int i = 0; i < hops; i++) begin
      $display("storm: clean %0d of %0d Sync intervals, hop %0d max|TE| so far %0.2f ns over %0d samples",
               n + STORM_WINDOW_SYNCS, storm_syncs, i + 1, inst[i].te_max, inst[i].te_samples);
    end
  end
  storm_tracing = 0;
  for (int i = 0; i < hops; i++) begin
    clean_te[i] = inst[i].te_max;
    $display("storm: hop %0d clean max|TE| %0.2f ns, mean %0.2f ns over %0d samples", i + 1, clean_te[i],
             (inst[i].te_samples > 0) ? inst[i].te_sum / real'(inst[i].te_samples) : 0.0,
             inst[i].te_samples);
    if (inst[i].te_samples == 0) inst[i].error("no clean time error samples");
  end

  // Let the clean tracers see that tracing stopped
  wait_ns(SYNC_NS / 8.0);

  // Counters before the storm
  for (int i = 0; i < hops; i++) begin
    for (int p = 0; p < 2; p++) begin
      robust_read_rx(i, p, rx_before[i][p]);
      for (int r = 0; r < 10; r++) rx_model_before[i][p][r] = robust_reason_count(i, p, atw_rx_reason_e'(r));
      apb_read(i, PD_PORT(p, 'h2C), outlier_before[i][p]);
      apb_read(i, PD_PORT(p, 'h20), multi_before[i][p]);
      model_outliers[i][p] = inst[i].pd_model[p].outliers;
      model_multi[i][p] = robust_pd_multi[i][p];
    end
    apb_read(i, SYNC_DISCARD_STALE(0), sync_before[i][0]);
    apb_read(i, SYNC_FU_NO_MATCH(0), sync_before[i][1]);
    apb_read(i, BMCA_REG(0, 'h64), steps_before[i]);
    pairing_stale[i] = robust_pairing[i][0].stale;
    pairing_no_match[i] = robust_pairing[i][0].no_match;
  end

  // Storm, with a progress check per window
  $display("storm: %0d%% of timing frames spoiled, %0d%% of Syncs held up to %0.0f ns, %0d%% of Pdelay_Resp held %0.0f to %0.0f ns, for %0d Sync intervals",
           storm_gm_side.corrupt_pct, storm_gm_held.sync_pct, storm_gm_held.sync_max_ns,
           storm_gm_held.resp_pct, storm_gm_held.resp_min_ns, storm_gm_held.resp_max_ns, storm_syncs);
  for (int i = 0; i < hops; i++) inst[i].start_te(0.0);
  storm_gm_side.active = 1;
  storm_tail_side.active = 1;
  storm_trace_start(hops, clean_te, "storm");
  for (int w = 0; w < storm_syncs / STORM_WINDOW_SYNCS; w++) storm_progress(hops, w, clean_te);
  storm_gm_side.active = 0;
  storm_tail_side.active = 0;
  storm_tracing = 0;
  for (int i = 0; i < hops; i++) storm_te[i] = inst[i].te_max;
  for (int i = 0; i < hops; i++) begin
    $display("storm: hop %0d storm mean time error %0.2f ns over %0d samples", i + 1,
             (inst[i].te_samples > 0) ? inst[i].te_sum / real'(inst[i].te_samples) : 0.0,
             inst[i].te_samples);
  end
  wait_ns(real'(STORM_DRAIN_SYNCS) * SYNC_NS);

  // Every bad frame counted, per reason and per port
  compared = 0;
  for (int i = 0; i < hops; i++) begin
    for (int p = 0; p < 2; p++) robust_read_rx(i, p, rx_after[i][p]);
  end
  for (int i = 0; i < hops; i++) begin
    for (int p = 0; p < 2; p++) begin
      for (int r = int'(ATW_RX_FCS); r <= int'(ATW_RX_RESERVED); r++) begin
        int counter;
        int model_count;
        int injected;
        counter = 3 + r - int'(ATW_RX_FCS);
        model_count = robust_reason_count(i, p, atw_rx_reason_e'(r)) - rx_model_before[i][p][r];
        injected = 0;
        if (i == 0 && p == 0) injected = storm_gm_side.reason_count(atw_rx_reason_e'(r));
        if (i == hops - 1 && p == 1) injected = storm_tail_side.reason_count(atw_rx_reason_e'(r));
        if (model_count != injected) begin
          inst[i].error($sformatf("port %0d: %0d frames with reason %s reached the port, %0d injected",
                                  p, model_count, atw_rx_reason_name(atw_rx_reason_e'(r)), injected));
        end
        storm_expect(i, $sformatf("port %0d %s", p, atw_rx_counter_name(counter)),
                     rx_after[i][p][counter] - rx_before[i][p][counter], injected, compared);
      end
    end
  end

  // Duplicates, spoiled pairs, rogue Announces and late responses
  for (int i = 0; i < hops; i++) begin
    apb_read(i, SYNC_DISCARD_STALE(0), sync_after[i][0]);
    apb_read(i, SYNC_FU_NO_MATCH(0), sync_after[i][1]);
    apb_read(i, BMCA_REG(0, 'h64), steps_after[i]);
    storm_expect(i, "DISCARD_STALE", sync_after[i][0] - sync_before[i][0],
                 robust_pairing[i][0].stale - pairing_stale[i], compared);
    storm_expect(i, "FU_NO_MATCH", sync_after[i][1] - sync_before[i][1],
                 robust_pairing[i][0].no_match - pairing_no_match[i], compared);
    storm_expect(i, "DISCARD_STEPS", steps_after[i] - steps_before[i],
                 (i == 0) ? storm_gm_side.rogue_announces : 0, compared);
    for (int p = 0; p < 2; p++) begin
      apb_read(i, PD_PORT(p, 'h2C), outlier_after[i][p]);
      apb_read(i, PD_PORT(p, 'h20), multi_after[i][p]);
      storm_expect(i, $sformatf("port %0d OUTLIER", p), outlier_after[i][p] - outlier_before[i][p],
                   inst[i].pd_model[p].outliers - model_outliers[i][p], compared);
      storm_expect(i, $sformatf("port %0d MULTI_RESP", p), multi_after[i][p] - multi_before[i][p],
                   robust_pd_multi[i][p] - model_multi[i][p], compared);
    end
  end
  if (storm_gm_side.duplicate_syncs != robust_pairing[0][0].stale - pairing_stale[0]) begin
    inst[0].error($sformatf("%0d duplicate Syncs sent, the pairing model found %0d stale",
                            storm_gm_side.duplicate_syncs, robust_pairing[0][0].stale - pairing_stale[0]));
  end

  // Pairing: relayed Follow_Ups and responder follow-ups
  mispaired = robust_mispaired + robust_poison_relays + robust_smp_poisoned + robust_smp_unexplained;
  for (int i = 0; i < hops; i++) mispaired += inst[i].relay_failed + inst[i].relay_unknown;

  // Report
  storm_gm_side.report();
  storm_tail_side.report();
  storm_gm_held.report();
  storm_tail_held.report();
  for (int i = 0; i < hops; i++) begin
    $display("storm: hop %0d max|TE| clean %0.2f ns, storm %0.2f ns (limit %0.2f ns), relayed Follow_Ups checked %0d, servo samples checked %0d",
             i + 1, clean_te[i], storm_te[i], 2.0 * clean_te[i], inst[i].relay_checked,
             robust_smp_checked[i]);
    if (storm_te[i] > 2.0 * clean_te[i]) begin
      inst[i].error($sformatf("storm max|TE| %0.2f ns beyond twice the clean %0.2f ns", storm_te[i],
                              clean_te[i]));
    end
    if (robust_smp_checked[i] == 0) inst[i].error("no servo sample checked");
  end
  $display("storm: mis-paired %0d (Pdelay_Resp checked %0d, Pdelay_Resp_Follow_Up checked %0d, spoiled relays %0d, spoiled samples %0d, unexplained samples %0d)",
           mispaired, robust_resp_checked, robust_rfu_checked, robust_poison_relays,
           robust_smp_poisoned, robust_smp_unexplained);
  $display("storm: %0d counters compared, good samples within %0.1f ns of the time error",
           compared, robust_smp_worst_ns);
  if (robust_resp_checked == 0 || robust_rfu_checked == 0) begin
    failures++;
    $display("ERROR: no responder pairing checked");
  end
  failures += storm_gm_side.errors + storm_tail_side.errors;
  finish(hops);
endtask
