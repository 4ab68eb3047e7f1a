// Median and minimum selector ahead of the peer delay gate

task automatic pdelay_select_set(logic [31:0] value, int window, bit minimum);
  apb_write(0, PD_SELECT, value);
  inst[0].pd_model[0].select_window = window;
  inst[0].pd_model[0].select_min = minimum;
  inst[0].pd_model[0].select_history.delete();
endtask

// Compare the published delay alone with the true link
task automatic pdelay_select_truth(real tolerance_ns, string when);
  logic [31:0] low;
  logic [31:0] high;
  real mld_ns;
  apb_read(0, MEAN_LINK_DELAY_LO(0), low);
  apb_read(0, MEAN_LINK_DELAY_HI(0), high);
  mld_ns = real'(atw_ivl_t'({high, low})) / 65536.0;
  $display("pdelay_select %s: meanLinkDelay %0.3f ns (link %0.3f ns)", when, mld_ns, link[0].mean_ns);
  if (mld_ns - link[0].mean_ns > tolerance_ns || link[0].mean_ns - mld_ns > tolerance_ns) begin
    inst[0].error($sformatf("%s: meanLinkDelay %0.3f ns, true link %0.3f ns", when, mld_ns, link[0].mean_ns));
  end
endtask

task automatic test_pdelay_select();
  localparam int PD_CYCLES = 10000;
  real interval_ns;
  logic [31:0] outliers_before;
  logic [31:0] outliers_after;
  start_watchdog(4_000_000);
  hops = 1;
  build_line(1, 120.0);
  gm.enabled = 0;
  gm.osc.set_freq_ppm(-45.0);
  set_oscillator(inst[0].osc, 20.0, 0.0);
  review_single(2000.0, 0.0);
  power_up(1);
  configure(0);

  // Median of three with the default gate
  interval_ns = real'(PD_CYCLES) * 12.5;
  apb_write(0, PD_TIMEOUT, PD_CYCLES / 2);
  apb_write(0, PD_INTERVAL, PD_CYCLES);
  pdelay_select_set(32'h0000_0300, 3, 0);
  apb_expect(0, PD_SELECT, 32'h0000_0300, "PD_SELECT");
  fork
    review_responder(now_ns());
  join_none
  for (int n = 0; n < 8; n++) review_next_exchange(interval_ns);
  check_pdelay_registers(0, 0);
  review_pd_truth(0, gm.osc, link[0].mean_ns, 2.0, "median, clean");

  // The median hides one response delayed by 1 us, which is still counted
  for (int round = 0; round < 2; round++) begin
    apb_read(0, PD_PORT(0, 'h2C), outliers_before);
    review_single(2000.0, 1000.0);
    $display("pdelay_select: median round %0d, Pdelay_Resp delayed by 1 us", round);
    review_next_exchange(interval_ns);
    review_single(2000.0, 0.0);
    check_pdelay_registers(0, 0);
    review_pd_truth(0, gm.osc, link[0].mean_ns, 2.0, "median, delayed response");
    apb_read(0, PD_PORT(0, 'h2C), outliers_after);
    $display("pdelay_select: OUTLIER %0d -> %0d", outliers_before, outliers_after);
    if (outliers_after - outliers_before != 1) begin
      inst[0].error($sformatf("OUTLIER moved by %0d, expected 1", outliers_after - outliers_before));
    end
    for (int n = 0; n < 4; n++) review_next_exchange(interval_ns);
    check_pdelay_registers(0, 0);
  end

  // Minimum of four passes over responses delayed by 40 ns in three of four.
  // The late responses still feed the ratio, so only the delay is held to the truth.
  pdelay_select_set(32'h0000_0401, 4, 1);
  $display("pdelay_select: minimum of four, three of four responses 40 ns late");
  for (int n = 0; n < 12; n++) begin
    review_single(2000.0, (n % 4 == 0) ? 0.0 : 40.0);
    review_next_exchange(interval_ns);
    if (n >= 4) begin
      check_pdelay_registers(0, 0);
      pdelay_select_truth(2.0, "minimum, late responses");
    end
  end
  finish(1);
endtask
