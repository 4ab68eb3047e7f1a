// Four domains relayed along a line

localparam int CHAIN_4D_SYNCS = 1000;
localparam real CHAIN_4D_PDV_NS = 10.0;
localparam real CHAIN_4D_STAGGER_NS = 28000.0;
localparam int CHAIN_4D_FRAME_MAX = 600;

// Background MAC frames on one port until the given time
task automatic chain_4d_traffic(int i, int p, real until_ns);
  int serial;
  serial = 0;
  while (now_ns() < until_ns) begin
    if (inst[i].mac_queue[p].size() < 2) begin
      inst[i].mac_send(p, inst[i].mac_data_frame(p, $urandom_range(CHAIN_4D_FRAME_MAX, 64), serial));
      serial++;
    end
    wait_ns(real'($urandom_range(40000, 10000)));
  end
endtask

task automatic test_chain_4d();
  bit locked;
  bit domains[ND];
  int waited;
  int numbers[4];
  string names[4];
  atw_storm_pkg::atw_domain_gm extra_gm[4];
  real mean_ns;
  real traffic_end;
  int too_large;

  start_watchdog(15_000_000);
  robust_reset_counts();
  numbers = '{0, 1, 20, 21};
  names = '{"Global Time", "Global Time secondary", "Working Clock", "Working Clock secondary"};

  // Line with noisy links, one grandmaster per domain on the head link
  mean_ns = 100.0;
  build_line(hops, mean_ns);
  for (int l = 0; l <= hops; l++) link[l].set_pdv(CHAIN_4D_PDV_NS);
  gm.link_mean_ns = mean_ns + CHAIN_4D_PDV_NS / 2.0;
  partner.link_mean_ns = mean_ns + CHAIN_4D_PDV_NS / 2.0;
  gm.pd_tolerance_ns += CHAIN_4D_PDV_NS;
  partner.pd_tolerance_ns += CHAIN_4D_PDV_NS;
  set_oscillator(gm.osc, 90.0, 100.0);
  set_oscillator(partner.osc, 90.0, 100.0);
  gm.domain_num = 8'(numbers[0]);
  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  robust_gm[0] = gm;

  // The grandmasters share one oscillator setting so their Syncs keep their spacing
  for (int d = 1; d < ND; d++) begin
    extra_gm[d] = new($sformatf("gm%0d", d), gm.clock_id + 64'(d));
    extra_gm[d].tx_wire = link[0].down;
    extra_gm[d].sync_interval_ns = gm.sync_interval_ns;
    extra_gm[d].announce_interval_ns = gm.announce_interval_ns;
    extra_gm[d].log_sync = gm.log_sync;
    extra_gm[d].log_announce = gm.log_announce;
    extra_gm[d].domain_num = 8'(numbers[d]);
    extra_gm[d].osc.set_freq_ppm(gm.osc.ppm);
    extra_gm[d].osc.set_drift(gm.osc.drift);
    if (d == 1) extra_gm[d].set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
    else extra_gm[d].set_timescale(48'($urandom_range(1_000_000)), real'($urandom_range(999_999_999)));
    robust_gm[d] = extra_gm[d];
  end
  for (int d = 0; d < ND; d++) begin
    $display("chain_4d: domain %0d (%s) domainNumber %0d, grandmaster at %0.3f s", d, names[d],
             numbers[d], fine_to_ns(robust_gm[d].gm_time(now_ns())) / 1.0e9);
  end
  for (int i = 0; i < hops; i++) begin
    set_oscillator(inst[i].osc, 90.0, 100.0);
    for (int d = 0; d < ND; d++) inst[i].steps_allowed[d] = 100;
    $display("chain_4d: hop %0d oscillator %0.2f ppm, drift %0.2f ppm/s", i + 1, inst[i].osc.ppm,
             inst[i].osc.drift);
  end

  // Start the monitors before reset release, because the instances answer each
  // other's Pdelay_Req while the later ones are still being configured
  robust_watch(hops);

  // Every domain relayed on every instance
  power_up(hops);
  for (int i = 0; i < hops; i++) begin
    configure(i);
    robust_rx_cfg.enable[0] = 1;
    robust_rx_cfg.domain_num[0] = 0;
    for (int d = 1; d < ND; d++) robust_configure_domain(i, d, numbers[d]);
  end
  traffic_end = now_ns() + real'(300 + 20 + CHAIN_4D_SYNCS + 40) * SYNC_NS;
  for (int i = 0; i < hops; i++) begin
    for (int p = 0; p < 2; p++) begin
      fork
        automatic int index = i;
        automatic int port = p;
        chain_4d_traffic(index, port, traffic_end);
      join_none
    end
  end
  gm.run();
  partner.run();
  for (int d = 1; d < ND; d++) begin
    wait_ns(CHAIN_4D_STAGGER_NS);
    extra_gm[d].run();
  end

  // Lock, then the time error of every domain over the measurement
  foreach (domains[d]) domains[d] = 1;
  robust_wait_lock(hops, domains, 300, locked, waited);
  if (!locked) finish(hops);
  wait_ns(20.0 * SYNC_NS);
  for (int i = 0; i < hops; i++) begin
    for (int d = 0; d < ND; d++) inst[i].steps_allowed[d] = inst[i].steps_seen[d];
  end
  robust_te_start();
  for (int block = 0; block < CHAIN_4D_SYNCS / 100; block++) begin
    wait_ns(100.0 * SYNC_NS);
    for (int i = 0; i < hops; i++) begin
      string figures;
      figures = "";
      for (int d = 0; d < ND; d++) figures = {figures, $sformatf(" %0.2f", robust_te_max[i][d])};
      $display("chain_4d: %0d of %0d Sync intervals, hop %0d max|TE| so far per domain%s ns (limit %0.1f ns)",
               100 * (block + 1), CHAIN_4D_SYNCS, i + 1, figures, 15.0 * real'(i + 1));
    end
  end
  robust_te_on = 0;

  // Report and check per hop and domain
  too_large = 0;
  for (int i = 0; i < hops; i++) begin
    for (int d = 0; d < ND; d++) begin
      real limit;
      limit = 15.0 * real'(i + 1);
      $display("chain_4d: hop %0d domain %0d (%s) max|TE| %0.2f ns (limit %0.1f ns, %0d samples, mean %0.2f ns), Follow_Ups relayed %0d",
               i + 1, d, names[d], robust_te_max[i][d], limit, robust_te_samples[i][d],
               (robust_te_samples[i][d] > 0) ? robust_te_sum[i][d] / real'(robust_te_samples[i][d]) : 0.0,
               robust_fu_out[i][d]);
      if (robust_te_samples[i][d] < CHAIN_4D_SYNCS * SYNC_CYCLES / 16 / 2) begin
        inst[i].error($sformatf("domain %0d: only %0d time error samples", d, robust_te_samples[i][d]));
      end
      if (robust_te_max[i][d] > limit) begin
        too_large++;
        inst[i].error($sformatf("domain %0d max|TE| %0.2f ns beyond %0.1f ns", d, robust_te_max[i][d], limit));
      end
      if (robust_fu_out[i][d] < CHAIN_4D_SYNCS) begin
        inst[i].error($sformatf("domain %0d: only %0d Follow_Ups relayed", d, robust_fu_out[i][d]));
      end
    end
    $display("chain_4d: hop %0d relayed corrections checked %0d, failed %0d; MAC frames checked %0d/%0d",
             i + 1, inst[i].relay_checked, inst[i].relay_failed, inst[i].mac_frames_checked[0],
             inst[i].mac_frames_checked[1]);
    if (inst[i].mac_frames_checked[0] + inst[i].mac_frames_checked[1] == 0) begin
      inst[i].error("no background MAC frame reached the PHY");
    end
  end
  $display("chain_4d: servo samples checked %0d, spoiled %0d, unexplained %0d", robust_smp_checked[0],
           robust_smp_poisoned, robust_smp_unexplained);
  finish(hops);
endtask
