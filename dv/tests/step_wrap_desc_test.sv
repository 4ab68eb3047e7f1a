// Items that wait across sixteen step or domain reset epochs

localparam int SWD_STEPS = 0;
localparam int SWD_RESETS = 1;
localparam int SWD_POLLS = 40;

typedef struct {
  logic [31:0] servo_samples;
  logic [31:0] sync_samples;
  logic [31:0] stale;
  logic [31:0] offset_lo;
  logic [31:0] offset_hi;
  logic [31:0] rx_sync;
  logic [31:0] discard_stale;
  logic [31:0] fu_no_match;
  logic [31:0] fu_timeout;
} swd_regs_t;

task automatic swd_read(output swd_regs_t r);
  apb_read(0, SERVO_SAMPLES(0), r.servo_samples);
  apb_read(0, SYNC_REG(0, 'h30), r.sync_samples);
  apb_read(0, SERVO_STALE(0), r.stale);
  apb_read(0, SERVO_REG(0, 'h28), r.offset_lo);
  apb_read(0, SERVO_REG(0, 'h2C), r.offset_hi);
  apb_read(0, SYNC_REG(0, 'h10), r.rx_sync);
  apb_read(0, SYNC_REG(0, 'h18), r.discard_stale);
  apb_read(0, SYNC_REG(0, 'h1C), r.fu_no_match);
  apb_read(0, SYNC_REG(0, 'h34), r.fu_timeout);
endtask

// Issue APB steps of +1 us to domain d, each once STEP_STATUS shows the one before
task automatic swd_steps(int d, int count, string label);
  logic [31:0] first;
  logic [31:0] status;
  apb_read(0, STEP_STATUS(d), first);
  for (int n = 0; n < count; n++) begin
    apb_write(0, CMD(d), CMD_STEP);
    status = first;
    for (int k = 0; k < SWD_POLLS && status[31:16] != 16'(first[31:16] + n + 1); k++) apb_read(0, STEP_STATUS(d), status);
    if (status[31:16] != 16'(first[31:16] + n + 1) || status[3:0] != 4'(first[3:0] + n + 1)) begin
      inst[0].error($sformatf("%s: STEP_STATUS(%0d) %h after step %0d from %h", label, d, status, n + 1, first));
    end
  end
endtask

// Pulse DOM_RESET(0) count times, each write once the one before has taken
// effect. An APB write takes several cycles and dom_rst follows DOM_RESET one
// cycle later, so only every fourth pulse is read back to fit in a 100 Mb/s Sync.
task automatic swd_resets(int count, string label);
  logic [31:0] first;
  logic [31:0] epochs;
  apb_read(0, DOM_EPOCHS, first);
  for (int n = 0; n < count; n++) begin
    apb_write(0, DOM_RESET, 32'h1);
    rel_after_tick(1);
    apb_write(0, DOM_RESET, 32'h0);
    rel_after_tick(1);

    // Check the epoch count
    if (n % 4 == 3 || n == count - 1) begin
      apb_read(0, DOM_EPOCHS, epochs);
      if (epochs[3:0] != 4'(first[3:0] + n + 1)) begin
        inst[0].error($sformatf("%s: DOM_EPOCHS %h after reset %0d from %h", label, epochs, n + 1, first));
      end
    end
  end
endtask

// Send one two-step pair with the Follow_Up 4 us after the Sync, and give
// the Sync count steps or domain resets from its sof beat on
task automatic swd_pair(int action, int count, string label, output swr_pair_t pair);
  int seen;
  longint start;
  longint sof_cycle;
  longint done_cycle;
  longint sync_eof_cycle;
  string what;
  bit sync_done;
  bit fu_done;
  pair.found = 0;
  seen = inst[0].rx_records[0].size();
  start = inst[0].cycle;
  sof_cycle = -1;
  done_cycle = -1;
  sync_eof_cycle = -1;
  sync_done = 0;
  fu_done = 0;
  if (action == SWD_STEPS) what = "steps";
  else what = "resets";
  gm.follow_up_gap_ns = 4000.0;
  fork
    gm.send_sync();
  join_none
  while (!fu_done && inst[0].cycle - start < 12_000) begin
    rel_after_tick();
    if (sof_cycle < 0 && inst[0].vif.phy_rx_valid[0] === 1'b1 && inst[0].vif.phy_rx_sof[0] === 1'b1 &&
        inst[0].rx_frame[0] != null && inst[0].frame_type(inst[0].rx_frame[0].data) == `ATW_MSG_SYNC) begin
      sof_cycle = inst[0].cycle;
      pair.dom_ingress = inst[0].tod_fine(0) - atw_ivl_to_fine(inst[0].rx_lat[0]) -
                         atw_fine_t'(inst[0].vif.phy_rx_phase[3:0]) * PHASE_FINE -
                         atw_ivl_to_fine(inst[0].asymmetry[0]);
      if (action == SWD_STEPS) swd_steps(0, count, label);
      else swd_resets(count, label);
      done_cycle = inst[0].cycle;
    end
    while (seen < inst[0].rx_records[0].size()) begin
      atw_phy_record r;
      r = inst[0].rx_records[0][seen];
      seen++;
      if (r.err) continue;
      if (inst[0].frame_type(r.data) == `ATW_MSG_SYNC) begin
        pair.sync_msg = inst[0].frame_msg(r.data);
        sync_eof_cycle = r.eof_cycle;
        sync_done = 1;
      end else if (sync_done && inst[0].frame_type(r.data) == `ATW_MSG_FOLLOW_UP) begin
        pair.fu_msg = inst[0].frame_msg(r.data);
        fu_done = 1;
      end
    end
  end
  pair.found = sync_done && fu_done;
  if (!pair.found) inst[0].error($sformatf("%s: the Sync and Follow_Up did not both reach port 0", label));
  $display("step_wrap_desc: %s: Sync sof at cycle %0d, %s done at cycle %0d, Sync eof at cycle %0d", label,
           sof_cycle, what, done_cycle, sync_eof_cycle);
  if (sof_cycle < 0 || done_cycle >= sync_eof_cycle) begin
    inst[0].error($sformatf("%s: the %s did not end while the Sync was received (done %0d, eof %0d)", label, what,
                            done_cycle, sync_eof_cycle));
  end

  // Give the engine and the servo time for the pair
  rel_after_tick(1500);
endtask

// Cases 1 and 2: no sample from the pair, then a normal pair
task automatic swd_case(int action, int count);
  swd_regs_t prior;
  swd_regs_t later;
  swr_pair_t pair;
  string label;
  if (action == SWD_STEPS) label = $sformatf("%0d APB steps during the Sync", count);
  else label = $sformatf("%0d domain resets during the Sync", count);
  swd_read(prior);
  swd_pair(action, count, label, pair);
  swd_read(later);
  $display("step_wrap_desc: %s: SAMPLES +%0d (sync +%0d), STALE_DROP +%0d, RX_SYNC +%0d, DISCARD_STALE +%0d, FU_NO_MATCH +%0d, FU_TIMEOUT +%0d, LAST_OFFSET %0.3f -> %0.3f ns",
           label,
           later.servo_samples - prior.servo_samples, later.sync_samples - prior.sync_samples,
           later.stale - prior.stale, later.rx_sync - prior.rx_sync, later.discard_stale - prior.discard_stale,
           later.fu_no_match - prior.fu_no_match, later.fu_timeout - prior.fu_timeout,
           real'(longint'({prior.offset_hi, prior.offset_lo})) / 65536.0,
           real'(longint'({later.offset_hi, later.offset_lo})) / 65536.0);
  if (later.servo_samples != prior.servo_samples || later.sync_samples != prior.sync_samples) begin
    inst[0].error($sformatf("%s: a sample was made from the Sync (SAMPLES +%0d, sync SAMPLES +%0d, STALE_DROP +%0d)",
                            label, later.servo_samples - prior.servo_samples,
                            later.sync_samples - prior.sync_samples, later.stale - prior.stale));
  end
  if (later.offset_lo != prior.offset_lo || later.offset_hi != prior.offset_hi) begin
    inst[0].error($sformatf("%s: LAST_OFFSET moved from %0.3f to %0.3f ns", label,
                            real'(longint'({prior.offset_hi, prior.offset_lo})) / 65536.0,
                            real'(longint'({later.offset_hi, later.offset_lo})) / 65536.0));
  end

  // The domain reset cleared any pending Sync and the stale Sync is dropped, so the Follow_Up matches nothing
  if (action == SWD_RESETS) begin
    if (later.fu_no_match - prior.fu_no_match != 1 || later.discard_stale != prior.discard_stale) begin
      inst[0].error($sformatf("%s: FU_NO_MATCH +%0d and DISCARD_STALE +%0d, expected +1 and +0", label,
                              later.fu_no_match - prior.fu_no_match, later.discard_stale - prior.discard_stale));
    end
  end
  rel_after_tick(2000);
  swr_normal_pair($sformatf("pair after %s", label));
endtask

// Case 3: a comparison across count steps of the primary is skipped
task automatic swd_monitor_case(int count);
  string label;
  logic [31:0] compares_before;
  logic [31:0] compares_after;
  longint next_compare;
  label = $sformatf("%0d steps between comparisons", count);
  $display("step_wrap_desc: monitor, %s", label);
  apb_write(0, SET_FRAC(1), 0);
  apb_write(0, SET_NS(1), 32'(int'(SWR_STEP_NS)));
  apb_write(0, SET_SEC_LO(1), 0);
  apb_write(0, SET_SEC_HI(1), 0);
  mon_compare_pair(1, 2, 50, 3);
  mon_periods(2, 1, 2, {label, " before"});

  // Steps right after the check, all before the next comparison
  next_compare = mon_phase_cycle;
  while (next_compare <= inst[0].cycle) next_compare += mon_period;
  apb_read(0, R_MON_COMPARES, compares_before);
  swd_steps(1, count, label);
  mon_stepped = 1;
  $display("step_wrap_desc: %s: steps done at cycle %0d, next comparison near cycle %0d", label, inst[0].cycle,
           next_compare);
  if (inst[0].cycle + 20 >= next_compare) inst[0].error($sformatf("%s: the steps ran into the comparison", label));
  mon_check_period(1, 2, {label, " across the steps"});
  apb_read(0, R_MON_COMPARES, compares_after);
  $display("step_wrap_desc: %s: MON_COMPARES +%0d across the steps, expected +0", label, compares_after - compares_before);
  if (compares_after != compares_before) begin
    inst[0].error($sformatf("%s: MON_COMPARES +%0d across the steps, expected +0 (skipped)", label,
                            compares_after - compares_before));
  end

  // The difference is now beyond the threshold, so the run builds to FAULT
  compares_before = compares_after;
  mon_periods(4, 1, 2, {label, " after"});
  apb_read(0, R_MON_COMPARES, compares_after);
  if (compares_after - compares_before != 4) begin
    inst[0].error($sformatf("%s: MON_COMPARES +%0d over 4 periods", label, compares_after - compares_before));
  end

  // Step back
  mon_step(1, -1000 * longint'(count));
  mon_periods(2, 1, 2, {label, " stepped back"});
  apb_write(0, R_MON_CFG, 0);
endtask

task automatic test_step_wrap_desc();
  int cases[3] = '{1, 16, 17};
  logic [31:0] status;
  logic [31:0] steps;
  start_watchdog(1_500_000);
  hops = 1;
  swr_pairs_checked = 0;
  build_line(1, 100.0);
  gm.enabled = 0;
  gm.set_timescale(PTP_EPOCH_SEC + 48'($urandom_range(1000)), real'($urandom_range(999_999_999)));
  set_oscillator(inst[0].osc, 50.0, 0.0);
  link[0].set_speed(0);
  inst[0].speed_1g[0] = 0;
  inst[0].keep_records = 1;
  inst[0].steps_allowed[0] = 1000;
  inst[0].steps_allowed[1] = 1000;
  power_up(1);
  configure(0);
  for (int d = 1; d < 3; d++) apb_write(0, DOM_CFG(d), dom_cfg_value(1, d));
  apb_write(0, PD_INTERVAL, 8000);
  apb_write(0, PD_TIMEOUT, 4000);
  apb_write(0, SYNC_RECEIPT_TIMEOUT(0), 50_000_000);

  // Servo steps only above 1 ms and sends no adjust
  apb_write(0, SERVO_REG(0, 'h04), 0);
  apb_write(0, SERVO_REG(0, 'h08), 0);
  apb_write(0, SERVO_REG(0, 'h0C), 1_000_000);
  apb_write(0, SERVO_REG(0, 'h1C), 32'h0008_FFFF);
  fork
    monio_record();
  join_none
  gm.run();
  partner.run();
  for (int n = 0; n < 40; n++) begin
    apb_read(0, PD_STATUS(0), status);
    if (status[0]) break;
    wait_ns(20_000.0);
  end
  if (!status[0]) inst[0].error("port 0 never became asCapable at 100 Mb/s");
  for (int d = 0; d < 2; d++) begin
    apb_write(0, SET_FRAC(d), 0);
    apb_write(0, SET_NS(d), 32'(int'(SWR_STEP_NS)));
    apb_write(0, SET_SEC_LO(d), 0);
    apb_write(0, SET_SEC_HI(d), 0);
  end

  // Pairs until the servo has stepped to the grandmaster, then one checked
  for (int n = 0; n < 6; n++) begin
    swr_pair_t pair;
    swr_pair(4000.0, 0, pair);
    apb_read(0, SERVO_STEPS(0), steps);
    rel_after_tick(2000);
    if (steps != 0 && n >= 2) break;
  end
  $display("step_wrap_desc: servo STEPS %0d after the first pairs at 100 Mb/s", steps);
  swr_normal_pair("pair before the cases");

  // Case 1, steps while the Sync is received
  foreach (cases[k]) swd_case(SWD_STEPS, cases[k]);

  // Case 2, domain resets while the Sync is received
  foreach (cases[k]) swd_case(SWD_RESETS, cases[k]);
  $display("step_wrap_desc: %0d normal pairs checked against the model", swr_pairs_checked);
  if (swr_pairs_checked != 1 + 2 * $size(cases)) inst[0].error("not every normal pair was checked");

  // Case 3, monitor of domains 1 and 2 across steps of domain 1
  mon_period = 4000;
  mon_checks = 0;
  foreach (cases[k]) swd_monitor_case(cases[k]);
  if (mon_checks != 9 * $size(cases)) inst[0].error($sformatf("%0d monitor checks", mon_checks));
  finish(1);
endtask
