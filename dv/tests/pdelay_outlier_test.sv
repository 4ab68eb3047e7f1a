// Pdelay_Resp delayed in transit

task automatic test_pdelay_outlier();
  localparam int PD_CYCLES = 10000;
  real interval_ns;
  logic [31:0] outliers_before;
  logic [31:0] outliers_after;
  start_watchdog(3_000_000);
  hops = 1;
  build_line(1, 120.0);
  gm.enabled = 0;
  gm.osc.set_freq_ppm(-45.0);
  set_oscillator(inst[0].osc, 20.0, 0.0);
  review_single(2000.0, 0.0);
  power_up(1);
  configure(0);

  // Shorten the interval and keep the default gate
  interval_ns = real'(PD_CYCLES) * 12.5;
  apb_write(0, PD_TIMEOUT, PD_CYCLES / 2);
  apb_write(0, PD_INTERVAL, PD_CYCLES);
  fork
    review_responder(now_ns());
  join_none
  for (int n = 0; n < 8; n++) review_next_exchange(interval_ns);
  check_pdelay_registers(0, 0);
  review_pd_truth(0, gm.osc, link[0].mean_ns, 2.0, "before the outlier");

  // Delay one Pdelay_Resp by 1 us on the wire, twice, with clean exchanges between
  for (int round = 0; round < 2; round++) begin
    apb_read(0, PD_PORT(0, 'h2C), outliers_before);
    review_single(2000.0, 1000.0);
    $display("pdelay_outlier: round %0d, Pdelay_Resp delayed by 1 us", round);
    review_next_exchange(interval_ns);
    review_single(2000.0, 0.0);
    apb_read(0, PD_PORT(0, 'h2C), outliers_after);
    $display("pdelay_outlier: OUTLIER %0d -> %0d", outliers_before, outliers_after);
    if (outliers_after - outliers_before != 1) begin
      inst[0].error($sformatf("OUTLIER moved by %0d, expected 1", outliers_after - outliers_before));
    end
    check_pdelay_registers(0, 0);
    review_pd_truth(0, gm.osc, link[0].mean_ns, 2.0, "after the delayed response");
    for (int n = 0; n < 4; n++) review_next_exchange(interval_ns);
    check_pdelay_registers(0, 0);
    review_pd_truth(0, gm.osc, link[0].mean_ns, 2.0, "after clean exchanges");
  end
  finish(1);
endtask
