// Sync pair across APB steps that bring the 4-bit step epoch round

localparam int SWR_FU_LATE_CYCLES = 4000;
localparam real SWR_STEP_NS = 1000.0;

typedef struct {
  logic [31:0] servo_samples;
  logic [31:0] sync_samples;
  logic [31:0] stale;
  logic [31:0] offset_lo;
  logic [31:0] offset_hi;
  logic [31:0] step_status;
} swr_regs_t;

typedef struct {
  bit found;
  atw_fine_t dom_ingress;
  atw_msg_t sync_msg;
  atw_msg_t fu_msg;
} swr_pair_t;

int swr_pairs_checked;

task automatic swr_read(output swr_regs_t r);
  apb_read(0, SERVO_SAMPLES(0), r.servo_samples);
  apb_read(0, SYNC_REG(0, 'h30), r.sync_samples);
  apb_read(0, SERVO_STALE(0), r.stale);
  apb_read(0, SERVO_REG(0, 'h28), r.offset_lo);
  apb_read(0, SERVO_REG(0, 'h2C), r.offset_hi);
  apb_read(0, STEP_STATUS(0), r.step_status);
endtask

// Send one two-step pair from the grandmaster with the Follow_Up gap_ns
// after the Sync, and give the domain ingress time of the Sync by the
// timestamp rule: the domain time shown in the cycle in which the sof beat
// is transferred, less RX_LAT, the phase and ASYMMETRY. With steps
// above 0, that many APB steps of +1 us are issued once the Sync has ended.
task automatic swr_pair(real gap_ns, int steps, output swr_pair_t pair);
  int seen;
  longint start;
  bit sync_done;
  bit fu_done;
  logic [31:0] status_before;
  logic [31:0] status_after;
  pair.found = 0;
  seen = inst[0].rx_records[0].size();
  start = inst[0].cycle;
  sync_done = 0;
  fu_done = 0;
  gm.follow_up_gap_ns = gap_ns;
  fork
    gm.send_sync();
  join_none
  while (!fu_done && inst[0].cycle - start < SWR_FU_LATE_CYCLES + 6000) begin
    rel_after_tick();
    if (inst[0].vif.phy_rx_valid[0] === 1'b1 && inst[0].vif.phy_rx_sof[0] === 1'b1 &&
        inst[0].rx_frame[0] != null && inst[0].frame_type(inst[0].rx_frame[0].data) == `ATW_MSG_SYNC) begin
      pair.dom_ingress = inst[0].tod_fine(0) - atw_ivl_to_fine(inst[0].rx_lat[0]) -
                         atw_fine_t'(inst[0].vif.phy_rx_phase[3:0]) * PHASE_FINE -
                         atw_ivl_to_fine(inst[0].asymmetry[0]);
    end
    while (seen < inst[0].rx_records[0].size()) begin
      atw_phy_record r;
      r = inst[0].rx_records[0][seen];
      seen++;
      if (r.err) continue;
      if (inst[0].frame_type(r.data) == `ATW_MSG_SYNC) begin
        pair.sync_msg = inst[0].frame_msg(r.data);
        sync_done = 1;
        if (steps > 0) begin
          rel_after_tick(50);
          apb_read(0, STEP_STATUS(0), status_before);
          for (int n = 0; n < steps; n++) apb_write(0, CMD(0), CMD_STEP);
          rel_after_tick(10);
          apb_read(0, STEP_STATUS(0), status_after);
          $display("step_wrap: %0d APB steps of +1 us by cycle %0d after the Sync, STEP_STATUS %h -> %h", steps,
                   inst[0].cycle - r.eof_cycle, status_before, status_after);
          if (status_after[31:16] - status_before[31:16] != 16'(steps) ||
              status_after[3:0] != 4'(status_before[3:0] + steps)) begin
            inst[0].error($sformatf("STEP_STATUS went from %h to %h over %0d APB steps", status_before,
                                    status_after, steps));
          end
        end
      end else if (sync_done && inst[0].frame_type(r.data) == `ATW_MSG_FOLLOW_UP) begin
        pair.fu_msg = inst[0].frame_msg(r.data);
        fu_done = 1;
      end
    end
  end
  pair.found = sync_done && fu_done;
  if (!pair.found) inst[0].error("the grandmaster's Sync and Follow_Up did not both reach port 0");

  // Give the engine and the servo time for the pair
  rel_after_tick(1500);
endtask

// LAST_OFFSET of a pair by the reference model, within one LSB of the
// meanLinkDelay for any value the model published
function automatic bit swr_offset_matches(swr_pair_t pair, longint seen_offset, output longint model_offset);
  atw_fine_t origin;
  atw_ivl_t corr;
  bit match;
  origin = atw_wts_to_fine(pair.fu_msg.origin);
  corr = atw_ivl_t'(pair.sync_msg.corr) + atw_ivl_t'(pair.fu_msg.corr);
  match = 0;
  model_offset = 0;
  foreach (inst[0].pd_hist[0][k]) begin
    atw_offset_t offset;
    longint e;
    offset = atw_offset_sample(pair.dom_ingress, origin, corr, inst[0].pd_hist[0][k].mld, int'(pair.fu_msg.csro));
    e = longint'(atw_offset_to_fine(offset) >>> 16);
    if (!match) model_offset = e;
    if (e - seen_offset <= TOLERANCE_LSB && seen_offset - e <= TOLERANCE_LSB) match = 1;
  end
  return match;
endfunction

// A normal pair: one sample whose offset is the model's
task automatic swr_normal_pair(string label);
  swr_regs_t prior;
  swr_regs_t later;
  swr_pair_t pair;
  longint seen_offset;
  longint model_offset;
  swr_read(prior);
  swr_pair(4000.0, 0, pair);
  swr_read(later);
  seen_offset = longint'({later.offset_hi, later.offset_lo});
  if (!swr_offset_matches(pair, seen_offset, model_offset)) begin
    inst[0].error($sformatf("%s: LAST_OFFSET %0d (%0.3f ns), model %0d (%0.3f ns)", label, seen_offset,
                            real'(seen_offset) / 65536.0, model_offset, real'(model_offset) / 65536.0));
  end
  $display("step_wrap: %s: SAMPLES +%0d (sync +%0d), STALE_DROP +%0d, LAST_OFFSET %0.3f ns, model %0.3f ns", label,
           later.servo_samples - prior.servo_samples, later.sync_samples - prior.sync_samples,
           later.stale - prior.stale, real'(seen_offset) / 65536.0, real'(model_offset) / 65536.0);
  if (later.servo_samples - prior.servo_samples != 1 || later.sync_samples - prior.sync_samples != 1) begin
    inst[0].error($sformatf("%s: SAMPLES +%0d, sync SAMPLES +%0d, expected +1", label,
                            later.servo_samples - prior.servo_samples, later.sync_samples - prior.sync_samples));
  end
  swr_pairs_checked++;
endtask

// A pair whose Follow_Up comes 4,000 cycles after the Sync, with steps in between
task automatic swr_stepped_pair(int steps);
  swr_regs_t prior;
  swr_regs_t later;
  swr_pair_t pair;
  string label;
  label = $sformatf("%0d steps between Sync and Follow_Up", steps);
  swr_read(prior);
  swr_pair(real'(SWR_FU_LATE_CYCLES) * 12.5, steps, pair);
  swr_read(later);
  $display("step_wrap: %s: SAMPLES +%0d (sync +%0d), STALE_DROP +%0d, LAST_OFFSET %0.3f -> %0.3f ns", label,
           later.servo_samples - prior.servo_samples, later.sync_samples - prior.sync_samples,
           later.stale - prior.stale, real'(longint'({prior.offset_hi, prior.offset_lo})) / 65536.0,
           real'(longint'({later.offset_hi, later.offset_lo})) / 65536.0);
  if (later.servo_samples != prior.servo_samples || later.sync_samples != prior.sync_samples) begin
    inst[0].error($sformatf("%s: a sample was made from a Sync taken before the steps (SAMPLES +%0d, sync SAMPLES +%0d, STALE_DROP +%0d)",
                            label, later.servo_samples - prior.servo_samples,
                            later.sync_samples - prior.sync_samples, later.stale - prior.stale));
  end
  if (later.offset_lo != prior.offset_lo || later.offset_hi != prior.offset_hi) begin
    inst[0].error($sformatf("%s: LAST_OFFSET moved from %0.3f to %0.3f ns", label,
                            real'(longint'({prior.offset_hi, prior.offset_lo})) / 65536.0,
                            real'(longint'({later.offset_hi, later.offset_lo})) / 65536.0));
  end
  swr_normal_pair($sformatf("pair after %0d steps", steps));
endtask

task automatic test_step_wrap();
  int cases[5] = '{1, 15, 16, 17, 32};
  logic [31:0] status;
  logic [31:0] steps;
  start_watchdog(1_500_000);
  hops = 1;
  swr_pairs_checked = 0;
  build_line(1, 100.0);
  gm.enabled = 0;
  gm.set_timescale(PTP_EPOCH_SEC + 48'($urandom_range(1000)), real'($urandom_range(999_999_999)));
  set_oscillator(inst[0].osc, 50.0, 0.0);
  inst[0].keep_records = 1;
  inst[0].steps_allowed[0] = 1000;
  power_up(1);
  configure(0);
  apb_write(0, PD_INTERVAL, 8000);
  apb_write(0, PD_TIMEOUT, 4000);
  apb_write(0, SYNC_RECEIPT_TIMEOUT(0), 50_000_000);

  // Servo steps only above 1 ms and sends no adjust, so every sample after
  // the first is a PI sample and the domain runs on its own
  apb_write(0, SERVO_REG(0, 'h04), 0);
  apb_write(0, SERVO_REG(0, 'h08), 0);
  apb_write(0, SERVO_REG(0, 'h0C), 1_000_000);
  apb_write(0, SERVO_REG(0, 'h1C), 32'h0008_FFFF);
  gm.run();
  partner.run();
  for (int n = 0; n < 40; n++) begin
    apb_read(0, PD_STATUS(0), status);
    if (status[0]) break;
    wait_ns(20_000.0);
  end
  if (!status[0]) inst[0].error("port 0 never became asCapable");
  apb_write(0, SET_FRAC(0), 0);
  apb_write(0, SET_NS(0), 32'(int'(SWR_STEP_NS)));
  apb_write(0, SET_SEC_LO(0), 0);
  apb_write(0, SET_SEC_HI(0), 0);

  // Pairs until the servo has stepped to the grandmaster, then one checked
  for (int n = 0; n < 6; n++) begin
    swr_pair_t pair;
    swr_pair(4000.0, 0, pair);
    apb_read(0, SERVO_STEPS(0), steps);
    rel_after_tick(2000);
    if (steps != 0 && n >= 2) break;
  end
  $display("step_wrap: servo STEPS %0d after the first pairs, time error %0.2f ns", steps, inst[0].te_last);
  swr_normal_pair("pair before the steps");

  foreach (cases[k]) begin
    rel_after_tick(2000);
    swr_stepped_pair(cases[k]);
  end
  $display("step_wrap: %0d normal pairs checked against the model", swr_pairs_checked);
  if (swr_pairs_checked != 1 + $size(cases)) inst[0].error("not every normal pair was checked");
  finish(1);
endtask
