// Four domains relayed along a line

localparam int CHAIN_4D_SYNCS = 1000;
localparam int CHAIN_4D_BLOCK = 100;
localparam int CHAIN_4D_LOCK_MAX = 300;
localparam int CHAIN_4D_SETTLE = 20;
localparam int CHAIN_4D_EXTRA_MAX = 10;
localparam real CHAIN_4D_PPM = 90.0;
localparam real CHAIN_4D_DRIFT_MAX = 100.0;
localparam real CHAIN_4D_PDV_NS = 10.0;
localparam real CHAIN_4D_STAGGER_NS = 28000.0;

function automatic int chain_4d_relay_checks(int i, logic [7:0] number);
  return inst[i].relay_checked_dom.exists(number) ? inst[i].relay_checked_dom[number] : 0;
endfunction

function automatic int chain_4d_relay_fails(int i, logic [7:0] number);
  return inst[i].relay_failed_dom.exists(number) ? inst[i].relay_failed_dom[number] : 0;
endfunction

// Check that the tail receives each domain's Announces with its grandmaster's timescale flag
function automatic void chain_4d_check_timescale(int numbers[4]);
  for (int d = 0; d < ND; d++) begin
    logic [7:0] number;
    number = 8'(numbers[d]);
    if (!partner.domain_announces.exists(number)) begin
      partner.error($sformatf("no relayed Announce of domainNumber %0d reached the tail", number));
      continue;
    end
    $display("chain_4d: domainNumber %0d, %0d Announces at the tail, ptpTimescale %0d (grandmaster %0d)", number,
             partner.domain_announces[number], partner.domain_timescale[number], robust_gm[d].ptp_timescale);
    if (partner.domain_timescale[number] != robust_gm[d].ptp_timescale) begin
      partner.error($sformatf("domainNumber %0d relayed with ptpTimescale %0d", number, partner.domain_timescale[number]));
    end
  end
endfunction

task automatic test_chain_4d();
  bit locked;
  bit domains[ND];
  int waited;
  int syncs;
  int measured;
  int extra;
  int run_intervals;
  real drift;
  int numbers[4];
  string names[4];
  atw_storm_pkg::atw_domain_gm extra_gm[4];
  real mean_ns;
  real traffic_end;
  bit short_of_follow_ups;
  int follow_ups_start[MAX_HOPS][ND];
  int follow_ups_block[MAX_HOPS][ND];
  int checks_start[MAX_HOPS][ND];
  int samples_block[MAX_HOPS][ND];
  int mac_start[MAX_HOPS][2];
  int mac_block[MAX_HOPS][2];

  // Measured intervals, which a quick run may shorten
  syncs = CHAIN_4D_SYNCS;
  if ($value$plusargs("CHAIN_4D_SYNCS=%d", syncs)) begin
    if (syncs < 1) syncs = 1;
    $display("chain_4d: measurement shortened to %0d Sync intervals by +CHAIN_4D_SYNCS", syncs);
  end
  run_intervals = CHAIN_4D_LOCK_MAX + CHAIN_4D_SETTLE + syncs + CHAIN_4D_EXTRA_MAX + 30;
  start_watchdog(longint'(run_intervals + 200) * SYNC_CYCLES);
  robust_reset_counts();
  numbers = '{0, 1, 20, 21};
  names = '{"Global Time", "Global Time secondary", "Working Clock", "Working Clock secondary"};

  // Limit the drift for the length of the run
  drift = drift_for_run(run_intervals, CHAIN_4D_DRIFT_MAX);

  // Build the line with noisy links
  mean_ns = 100.0;
  build_line(hops, mean_ns);
  set_line_pdv(hops, mean_ns, CHAIN_4D_PDV_NS);
  set_oscillator(gm.osc, CHAIN_4D_PPM, drift);
  set_oscillator(partner.osc, CHAIN_4D_PPM, drift);
  gm.domain_num = 8'(numbers[0]);
  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  robust_gm[0] = gm;

  // Add one grandmaster per further domain on the head link
  for (int d = 1; d < ND; d++) begin
    extra_gm[d] = new($sformatf("gm%0d", d), gm.clock_id + 64'(d));
    extra_gm[d].tx_wire = link[0].down;
    extra_gm[d].sync_interval_ns = gm.sync_interval_ns;
    extra_gm[d].announce_interval_ns = gm.announce_interval_ns;
    extra_gm[d].log_sync = gm.log_sync;
    extra_gm[d].log_announce = gm.log_announce;
    extra_gm[d].domain_num = 8'(numbers[d]);
    set_oscillator(extra_gm[d].osc, CHAIN_4D_PPM, drift);
    if (d == 1) extra_gm[d].set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
    else extra_gm[d].set_timescale(48'($urandom_range(1_000_000)), real'($urandom_range(999_999_999)));
    extra_gm[d].ptp_timescale = (d < 2);
    robust_gm[d] = extra_gm[d];
  end
  for (int d = 0; d < ND; d++) begin
    $display("chain_4d: domain %0d (%s) domainNumber %0d, grandmaster at %0.3f s, %0.2f ppm, drift %0.2f ppm/s",
             d, names[d], numbers[d], fine_to_ns(robust_gm[d].gm_time(now_ns())) / 1.0e9,
             robust_gm[d].osc.ppm, robust_gm[d].osc.drift);
  end
  for (int i = 0; i < hops; i++) begin
    set_oscillator(inst[i].osc, CHAIN_4D_PPM, drift);
    for (int d = 0; d < ND; d++) inst[i].steps_allowed[d] = 100;
    $display("chain_4d: hop %0d oscillator %0.2f ppm, drift %0.2f ppm/s", i + 1, inst[i].osc.ppm,
             inst[i].osc.drift);
  end

  // Start the monitors before reset release, because the instances answer each
  // other's Pdelay_Req while the later ones are still being configured
  robust_watch(hops);

  // Relay every domain on every instance
  power_up(hops);
  for (int i = 0; i < hops; i++) begin
    configure(i);
    robust_rx_cfg.enable[0] = 1;
    robust_rx_cfg.domain_num[0] = 0;
    for (int d = 1; d < ND; d++) robust_configure_domain(i, d, numbers[d]);
  end

  // Start the traffic and the grandmasters
  traffic_end = now_ns() + real'(run_intervals) * SYNC_NS;
  start_line_traffic(hops, traffic_end);
  gm.run();
  partner.run();
  for (int d = 1; d < ND; d++) begin
    wait_ns(CHAIN_4D_STAGGER_NS);
    extra_gm[d].run();
  end

  // Wait for lock of every domain
  foreach (domains[d]) domains[d] = 1;
  robust_wait_lock(hops, domains, CHAIN_4D_LOCK_MAX, locked, waited);
  if (!locked) finish(hops);
  chain_4d_check_timescale(numbers);
  wait_ns(real'(CHAIN_4D_SETTLE) * SYNC_NS);
  for (int i = 0; i < hops; i++) begin
    for (int d = 0; d < ND; d++) inst[i].steps_allowed[d] = inst[i].steps_seen[d];
  end

  // Take the counts at the start of the measurement
  for (int i = 0; i < hops; i++) begin
    for (int d = 0; d < ND; d++) begin
      follow_ups_start[i][d] = robust_fu_out[i][d];
      follow_ups_block[i][d] = robust_fu_out[i][d];
      checks_start[i][d] = chain_4d_relay_checks(i, 8'(numbers[d]));
      samples_block[i][d] = 0;
    end
    for (int p = 0; p < 2; p++) begin
      mac_start[i][p] = inst[i].mac_frames_checked[p];
      mac_block[i][p] = inst[i].mac_frames_checked[p];
    end
  end
  robust_te_start();
  $display("chain_4d: measuring %0d Sync intervals from %0.3f ms", syncs, now_ns() / 1.0e6);

  // Print and check progress after every block of intervals
  measured = 0;
  while (measured < syncs) begin
    int length;
    length = (syncs - measured < CHAIN_4D_BLOCK) ? syncs - measured : CHAIN_4D_BLOCK;
    wait_ns(real'(length) * SYNC_NS);
    measured += length;
    for (int i = 0; i < hops; i++) begin
      string figures;
      string counts;
      string states;
      figures = "";
      counts = "";
      states = "";
      for (int d = 0; d < ND; d++) begin
        logic [31:0] status;
        int relayed;
        apb_read(i, SERVO_STATUS(d), status);
        relayed = robust_fu_out[i][d] - follow_ups_block[i][d];
        follow_ups_block[i][d] = robust_fu_out[i][d];
        figures = {figures, $sformatf(" %0.2f", robust_te_max[i][d])};
        counts = {counts, $sformatf(" %0d", relayed)};
        states = {states, $sformatf(" %0d", status[1:0])};

        // A block boundary can fall on either side of one Follow_Up
        if (relayed < length - 1) begin
          inst[i].error($sformatf("domain %0d relayed %0d Follow_Ups in %0d Sync intervals", d, relayed,
                                  length));
        end
        if (robust_te_samples[i][d] == samples_block[i][d]) begin
          inst[i].error($sformatf("domain %0d: no time error sample in %0d Sync intervals", d, length));
        end
        samples_block[i][d] = robust_te_samples[i][d];
      end
      for (int p = 0; p < 2; p++) begin
        if (inst[i].mac_frames_checked[p] == mac_block[i][p]) begin
          inst[i].error($sformatf("port %0d: no background MAC frame reached the PHY in %0d Sync intervals",
                                  p, length));
        end
        mac_block[i][p] = inst[i].mac_frames_checked[p];
      end
      $display("chain_4d: %0d of %0d Sync intervals, hop %0d max|TE| so far%s ns (limit %0.1f ns), Follow_Ups in block%s, servo state%s",
               measured, syncs, i + 1, figures, 15.0 * real'(i + 1), counts, states);
    end

    // Flush the log at once, because it is block-buffered and a run that is
    // stopped early would otherwise lose its last partial figures
    $fflush();
  end

  // Extend by a few intervals when a Follow_Up of the last one is still on its way
  extra = 0;
  do begin
    short_of_follow_ups = 0;
    for (int i = 0; i < hops; i++) begin
      for (int d = 0; d < ND; d++) begin
        if (robust_fu_out[i][d] - follow_ups_start[i][d] < syncs) short_of_follow_ups = 1;
      end
    end
    if (short_of_follow_ups && extra < CHAIN_4D_EXTRA_MAX) begin
      wait_ns(SYNC_NS);
      extra++;
    end
  end while (short_of_follow_ups && extra < CHAIN_4D_EXTRA_MAX);
  robust_te_on = 0;
  if (extra > 0) $display("chain_4d: measurement extended by %0d Sync intervals", extra);

  // Report and check every hop and domain
  for (int i = 0; i < hops; i++) begin
    for (int d = 0; d < ND; d++) begin
      real limit;
      int relayed;
      int checked;
      limit = 15.0 * real'(i + 1);
      relayed = robust_fu_out[i][d] - follow_ups_start[i][d];
      checked = chain_4d_relay_checks(i, 8'(numbers[d])) - checks_start[i][d];
      $display("chain_4d: hop %0d domain %0d (%s) max|TE| %0.2f ns (limit %0.1f ns, %0d samples, mean %0.2f ns), Follow_Ups relayed %0d, corrections checked %0d (failed %0d since reset)",
               i + 1, d, names[d], robust_te_max[i][d], limit, robust_te_samples[i][d],
               (robust_te_samples[i][d] > 0) ? robust_te_sum[i][d] / real'(robust_te_samples[i][d]) : 0.0,
               relayed, checked, chain_4d_relay_fails(i, 8'(numbers[d])));
      if (robust_te_samples[i][d] < syncs * SYNC_CYCLES / 16 / 2) begin
        inst[i].error($sformatf("domain %0d: only %0d time error samples", d, robust_te_samples[i][d]));
      end
      if (robust_te_max[i][d] > limit) begin
        inst[i].error($sformatf("domain %0d max|TE| %0.2f ns beyond %0.1f ns", d, robust_te_max[i][d], limit));
      end
      if (relayed < syncs) begin
        inst[i].error($sformatf("domain %0d: only %0d Follow_Ups relayed in %0d Sync intervals", d, relayed,
                                syncs + extra));
      end
      if (checked < syncs) begin
        inst[i].error($sformatf("domain %0d: only %0d relayed corrections checked against the model", d,
                                checked));
      end
    end
    $display("chain_4d: hop %0d relayed corrections checked %0d, failed %0d; MAC frames checked %0d/%0d",
             i + 1, inst[i].relay_checked, inst[i].relay_failed,
             inst[i].mac_frames_checked[0] - mac_start[i][0], inst[i].mac_frames_checked[1] - mac_start[i][1]);
  end
  chain_4d_check_timescale(numbers);
  $display("chain_4d: servo samples checked %0d/%0d/%0d/%0d, spoiled %0d, unexplained %0d, worst %0.1f ns off the time error",
           robust_smp_checked[0], robust_smp_checked[1], robust_smp_checked[2], robust_smp_checked[3],
           robust_smp_poisoned, robust_smp_unexplained, robust_smp_worst_ns);
  finish(hops);
endtask
