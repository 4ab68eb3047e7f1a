// Negative and mixed-sign peer delays

// Error of the responder's t2 in ns, taken when a request arrives. A t2
// reported early lengthens t3 - t2 and lowers the delay by half the error
// without touching the ratio, which uses only t3 and t4.
real pdn_t2_error_ns;
int pdn_requests;

// Answer one Pdelay_Req two-step, 2 us after it arrived, with t2 off by the error
task automatic pdn_answer(atw_msg_t req, atw_fine_t t2, real t_rx_ns);
  atw_msg_t msg;
  logic [79:0] wts;
  atw_fine_t t3;
  real depart;
  wait_until_ns(t_rx_ns + 2000.0);
  msg = gm.new_msg(`ATW_MSG_PDELAY_RESP);
  msg.seq = req.seq;
  msg.req_id = req.src_id;
  msg.flags[`ATW_FLAG_TWO_STEP] = 1'b1;
  wts = atw_fine_to_wts(t2);
  msg.origin = wts;
  msg.corr = atw_fine_to_ivl(t2 - atw_wts_to_fine(wts));
  gm.send_raw(gm.frame_of(msg), 0, 0.0, depart);
  t3 = gm.osc.local_fine(depart);

  wait_until_ns(t_rx_ns + 3500.0);
  msg = gm.new_msg(`ATW_MSG_PDELAY_RFU);
  msg.seq = req.seq;
  msg.req_id = req.src_id;
  wts = atw_fine_to_wts(t3);
  msg.origin = wts;
  msg.corr = atw_fine_to_ivl(t3 - atw_wts_to_fine(wts));
  gm.send_raw(gm.frame_of(msg), 0, 0.0, depart);
endtask

// Answer every Pdelay_Req of instance 0 port 0
task automatic pdn_responder();
  atw_wire_frame f;
  pdn_requests = 0;
  forever begin
    link[0].up.mbx.get(f);
    wait_until_ns(f.arrive_ns + real'(f.data.size()) * link[0].up.byte_ns());
    if (!f.err && atw_fcs_ok(f.data)) begin
      atw_parsed_t parsed;
      parsed = atw_parse(f.data);
      if (parsed.is_ptp && parsed.msg.msg_type == `ATW_MSG_PDELAY_REQ) begin
        atw_fine_t t2;
        t2 = gm.osc.local_fine(f.arrive_ns) - ns_to_fine(pdn_t2_error_ns);
        pdn_requests++;
        fork
          pdn_answer(parsed.msg, t2, f.arrive_ns);
        join_none
      end
    end
  end
endtask

// Wait for the next request of port 0 and then half an interval, which
// leaves the exchange completed and published
task automatic pdn_next_exchange(real interval_ns);
  int seen;
  seen = pdn_requests;
  while (pdn_requests == seen) wait_ns(1000.0);
  wait_ns(0.5 * interval_ns);
endtask

// Write the selector and the gate and mirror them in the model
task automatic pdn_configure(int window, bit minimum, int gate_ns);
  apb_write(0, PD_GATE, gate_ns);
  apb_write(0, PD_SELECT, {21'd0, 3'(window), 7'd0, minimum});
  inst[0].pd_model[0].gate = atw_ivl_t'(gate_ns) <<< 16;
  inst[0].pd_model[0].select_window = window;
  inst[0].pd_model[0].select_min = minimum;
  inst[0].pd_model[0].select_history.delete();
endtask

// Compare the published delay, ratio and asCapable of port 0 with the model
task automatic pdn_check(string when, int thresh_ns);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] ratio;
  logic [31:0] status;
  atw_ivl_t mld;
  atw_ivl_t expected;
  int expected_eps;
  bit expected_capable;
  apb_read(0, MEAN_LINK_DELAY_LO(0), low);
  apb_read(0, MEAN_LINK_DELAY_HI(0), high);
  apb_read(0, NRR(0), ratio);
  apb_read(0, PD_STATUS(0), status);
  mld = {high, low};
  expected = inst[0].pd_model[0].delay;
  expected_eps = inst[0].pd_model[0].ratio_valid ? inst[0].pd_model[0].eps : 0;
  expected_capable = inst[0].pd_model[0].delay_valid && inst[0].pd_model[0].ratio_valid &&
                     expected <= (atw_ivl_t'(thresh_ns) <<< 16);
  $display("pdelay_negative %s: MEAN_LINK_DELAY %h (%0d, %0.4f ns), model %h (%0d, %0.4f ns), NRR %0d (model %0d), STATUS %h",
           when, mld, mld, real'(mld) / 65536.0, expected, expected, real'(expected) / 65536.0,
           int'(ratio), expected_eps, status);
  if (mld - expected > TOLERANCE_LSB || expected - mld > TOLERANCE_LSB) begin
    inst[0].error($sformatf("%s: MEAN_LINK_DELAY %h, model %h", when, mld, expected));
  end
  if (int'(ratio) - expected_eps > 1 || expected_eps - int'(ratio) > 1) begin
    inst[0].error($sformatf("%s: NRR %0d, model %0d", when, int'(ratio), expected_eps));
  end
  if (status[0] !== expected_capable) begin
    inst[0].error($sformatf("%s: asCapable %0d, expected %0d with meanLinkDelay %0d and PD_DELAY_THRESH %0d ns",
                            when, status[0], expected_capable, expected, thresh_ns));
  end
endtask

// Write PD_DELAY_THRESH and compare asCapable with the model's delay
task automatic pdn_thresh(int thresh_ns);
  apb_write(0, PD_DELAY_THRESH, thresh_ns);
  wait_cycles(0, 4);
  pdn_check($sformatf("PD_DELAY_THRESH %0d ns", thresh_ns), thresh_ns);
endtask

task automatic test_pdelay_negative();
  localparam int PD_CYCLES = 10000;
  localparam real LINK_NS = 40.0;
  // The reported case, -3131101 x 2^-16 ns, from t4 - t1 = 2080.47 ns and t3 - t2 = 2176.02 ns
  localparam atw_ivl_t CASE_LSB = -64'sd3131101;
  real case_error_ns;
  real interval_ns;
  real errors_ns[$];
  logic [31:0] outliers_before;
  logic [31:0] outliers_after;
  int model_before;
  start_watchdog(6_000_000);
  hops = 1;
  build_line(1, LINK_NS);
  gm.enabled = 0;
  gm.osc.set_freq_ppm(-30.0);
  set_oscillator(inst[0].osc, 20.0, 0.0);
  case_error_ns = 2176.02 - 2080.47 + 2.0 * LINK_NS;
  pdn_t2_error_ns = case_error_ns;
  power_up(1);
  configure(0);

  // Window 1 and no gate, so s = d exactly
  interval_ns = real'(PD_CYCLES) * 12.5;
  apb_write(0, PD_TIMEOUT, PD_CYCLES / 2);
  apb_write(0, PD_INTERVAL, PD_CYCLES);
  pdn_configure(1, 0, 0);
  fork
    pdn_responder();
  join_none
  $display("pdelay_negative: %0.1f ns link, responder t2 %0.2f ns early, window 1, gate off", LINK_NS,
           case_error_ns);
  for (int n = 0; n < 6; n++) begin
    pdn_next_exchange(interval_ns);
    if (n >= 2) pdn_check($sformatf("window 1, exchange %0d", n), 800);
  end

  // Hold the model to the reported figure, so the stimulus is the reported case
  $display("pdelay_negative: model delay %0d, reported case %0d (2^-16 ns)", inst[0].pd_model[0].delay,
           CASE_LSB);
  if (!inst[0].pd_model[0].delay_valid || inst[0].pd_model[0].delay - CASE_LSB > 65536 ||
      CASE_LSB - inst[0].pd_model[0].delay > 65536) begin
    inst[0].error($sformatf("model delay %0d is not within 1 ns of the reported case %0d",
                            inst[0].pd_model[0].delay, CASE_LSB));
  end

  // A negative delay is below every threshold, a positive one above a low threshold
  pdn_thresh(0);
  pdn_thresh(30);
  pdn_t2_error_ns = 0.0;
  pdn_next_exchange(interval_ns);

  // Check against the 30 ns still in PD_DELAY_THRESH, which the new delay exceeds
  pdn_check("window 1, positive delay", 30);
  pdn_thresh(30);
  pdn_thresh(60);
  pdn_thresh(800);

  // Windows of 3 and 5, median and minimum, with the gate on
  errors_ns = '{176.0, 120.0, 40.0, 200.0, 20.0, 300.0, 176.0, 60.0, 160.0, 520.0, 90.0, 240.0, 0.0, 176.0};
  for (int round = 0; round < 4; round++) begin
    int window;
    bit minimum;
    int gate_ns;
    window = (round < 2) ? 3 : 5;
    minimum = round % 2;
    gate_ns = (round % 2) ? 60 : 100;
    pdn_configure(window, minimum, gate_ns);
    $display("pdelay_negative: window %0d, %s, PD_GATE %0d ns", window, minimum ? "minimum" : "median", gate_ns);
    apb_read(0, PD_PORT(0, 'h2C), outliers_before);
    model_before = inst[0].pd_model[0].outliers;
    foreach (errors_ns[k]) begin
      pdn_t2_error_ns = errors_ns[(k + 3 * round) % errors_ns.size()];
      pdn_next_exchange(interval_ns);
      pdn_check($sformatf("window %0d %s gate %0d, t2 error %0.0f ns", window, minimum ? "min" : "median",
                          gate_ns, pdn_t2_error_ns), 800);
    end
    apb_read(0, PD_PORT(0, 'h2C), outliers_after);
    $display("pdelay_negative: OUTLIER +%0d, model +%0d", outliers_after - outliers_before,
             inst[0].pd_model[0].outliers - model_before);
    if (outliers_after - outliers_before != inst[0].pd_model[0].outliers - model_before) begin
      inst[0].error($sformatf("window %0d: OUTLIER moved by %0d, model by %0d", window,
                              outliers_after - outliers_before, inst[0].pd_model[0].outliers - model_before));
    end
  end

  // A negative delay out of the window against the threshold
  pdn_t2_error_ns = case_error_ns;
  for (int n = 0; n < 3; n++) pdn_next_exchange(interval_ns);
  pdn_check("window 5 minimum, negative delay", 800);
  pdn_thresh(0);
  pdn_thresh(800);
  finish(1);
endtask
