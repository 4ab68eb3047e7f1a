// Sync pairs across step and domain reset epochs

localparam int SWR_FU_LATE_CYCLES = 4000;
localparam int SWR_PAIR_CYCLES = 12_000;
localparam int SWR_POLLS = 40;
localparam real SWR_STEP_NS = 1000.0;

// What the test does to domain 0 while a pair is received
typedef enum int {
  SWR_NOTHING,
  SWR_STEPS_AFTER_EOF,
  SWR_STEPS_FROM_SOF,
  SWR_RESETS_FROM_SOF
} swr_action_e;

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
} swr_regs_t;

typedef struct {
  bit found;
  longint sof_cycle;
  longint done_cycle;
  longint eof_cycle;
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
  apb_read(0, SYNC_REG(0, 'h10), r.rx_sync);
  apb_read(0, SYNC_REG(0, 'h18), r.discard_stale);
  apb_read(0, SYNC_REG(0, 'h1C), r.fu_no_match);
  apb_read(0, SYNC_REG(0, 'h34), r.fu_timeout);
endtask

function automatic real swr_offset_ns(swr_regs_t r);
  return real'(longint'({r.offset_hi, r.offset_lo})) / 65536.0;
endfunction

// Read STEP_STATUS(d) up to polls times until it shows done steps since first
task automatic swr_step_status(int d, logic [31:0] first, int done, int polls, string label,
                               output logic [31:0] status);
  status = first;
  for (int k = 0; k < polls && status[31:16] != 16'(first[31:16] + done); k++) apb_read(0, STEP_STATUS(d), status);
  if (status[31:16] != 16'(first[31:16] + done) || status[3:0] != 4'(first[3:0] + done)) begin
    inst[0].error($sformatf("%s: STEP_STATUS(%0d) %h after step %0d from %h", label, d, status, done, first));
  end
endtask

// Issue APB steps of +1 us to domain d. Steps written back to back are
// checked once, 10 cycles after the last write. Other steps are written each
// once STEP_STATUS shows the one before.
task automatic swr_steps(int d, int count, bit back_to_back, string label);
  logic [31:0] first;
  logic [31:0] status;
  apb_read(0, STEP_STATUS(d), first);
  status = first;
  for (int n = 0; n < count; n++) begin
    apb_write(0, CMD(d), CMD_STEP);
    if (!back_to_back) swr_step_status(d, first, n + 1, SWR_POLLS, label, status);
  end
  if (back_to_back) begin
    rel_after_tick(10);
    swr_step_status(d, first, count, 1, label, status);
  end
  $display("%s: %s: %0d APB steps of +1 us, STEP_STATUS(%0d) %h -> %h", test_name, label, count, d, first, status);
endtask

// Pulse DOM_RESET(0) count times, each write once the one before has taken
// effect. An APB write takes several cycles and dom_rst follows DOM_RESET one
// cycle later, so only every fourth pulse is read back to fit in a 100 Mb/s Sync.
task automatic swr_resets(int count, string label);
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

function automatic string swr_action_text(swr_action_e action);
  if (action == SWR_RESETS_FROM_SOF) return "resets";
  return "steps";
endfunction

// Port 0 shows the sof beat of a frame of the given message type
function automatic bit swr_rx_sof(int msg_type);
  return inst[0].vif.phy_rx_valid[0] === 1'b1 && inst[0].vif.phy_rx_sof[0] === 1'b1 &&
         inst[0].rx_frame[0] != null && inst[0].frame_type(inst[0].rx_frame[0].data) == msg_type;
endfunction

// Take the next record of port 0 without err after the first seen
function automatic bit swr_next_record(inout int seen, output atw_phy_record r);
  while (seen < inst[0].rx_records[0].size()) begin
    r = inst[0].rx_records[0][seen];
    seen++;
    if (!r.err) return 1;
  end
  return 0;
endfunction

// Send one two-step pair from the grandmaster with the Follow_Up gap_ns
// after the Sync, and give the domain ingress time of the Sync by the
// timestamp rule: the domain time shown in the cycle in which the sof beat
// is transferred, less RX_LAT, the phase and ASYMMETRY. The action on
// domain 0 starts at the Sync's sof beat or 50 cycles after its eof.
task automatic swr_pair(real gap_ns, swr_action_e action, int count, string label, output swr_pair_t pair);
  int seen;
  longint start;
  bit sync_done;
  bit fu_done;
  atw_phy_record r;
  pair.found = 0;
  pair.sof_cycle = -1;
  pair.done_cycle = -1;
  pair.eof_cycle = -1;
  seen = inst[0].rx_records[0].size();
  start = inst[0].cycle;
  sync_done = 0;
  fu_done = 0;
  gm.follow_up_gap_ns = gap_ns;
  fork
    gm.send_sync();
  join_none
  while (!fu_done && inst[0].cycle - start < SWR_PAIR_CYCLES) begin
    rel_after_tick();
    if (pair.sof_cycle < 0 && swr_rx_sof(`ATW_MSG_SYNC)) begin
      pair.sof_cycle = inst[0].cycle;
      pair.dom_ingress = inst[0].tod_fine(0) - atw_ivl_to_fine(inst[0].rx_lat[0]) -
                         atw_fine_t'(inst[0].vif.phy_rx_phase[3:0]) * PHASE_FINE -
                         atw_ivl_to_fine(inst[0].asymmetry[0]);
      if (action == SWR_STEPS_FROM_SOF) swr_steps(0, count, 0, label);
      if (action == SWR_RESETS_FROM_SOF) swr_resets(count, label);
      pair.done_cycle = inst[0].cycle;
    end
    while (swr_next_record(seen, r)) begin
      if (inst[0].frame_type(r.data) == `ATW_MSG_SYNC) begin
        pair.sync_msg = inst[0].frame_msg(r.data);
        pair.eof_cycle = r.eof_cycle;
        sync_done = 1;
        if (action == SWR_STEPS_AFTER_EOF) begin
          rel_after_tick(50);
          swr_steps(0, count, 1, label);
          pair.done_cycle = inst[0].cycle;
        end
      end else if (sync_done && inst[0].frame_type(r.data) == `ATW_MSG_FOLLOW_UP) begin
        pair.fu_msg = inst[0].frame_msg(r.data);
        fu_done = 1;
      end
    end
  end
  pair.found = sync_done && fu_done;
  if (!pair.found) inst[0].error($sformatf("%s: the Sync and Follow_Up did not both reach port 0", label));

  // Check that steps or resets from the sof ended while the Sync was received
  if (action != SWR_NOTHING) begin
    $display("%s: %s: Sync sof at cycle %0d, eof at cycle %0d, %s done at cycle %0d", test_name, label,
             pair.sof_cycle, pair.eof_cycle, swr_action_text(action), pair.done_cycle);
  end
  if ((action == SWR_STEPS_FROM_SOF || action == SWR_RESETS_FROM_SOF) &&
      (pair.sof_cycle < 0 || pair.done_cycle >= pair.eof_cycle)) begin
    inst[0].error($sformatf("%s: the %s did not end while the Sync was received (done %0d, eof %0d)", label,
                            swr_action_text(action), pair.done_cycle, pair.eof_cycle));
  end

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
  swr_pair(4000.0, SWR_NOTHING, 0, label, pair);
  swr_read(later);
  seen_offset = longint'({later.offset_hi, later.offset_lo});
  if (!swr_offset_matches(pair, seen_offset, model_offset)) begin
    inst[0].error($sformatf("%s: LAST_OFFSET %0d (%0.3f ns), model %0d (%0.3f ns)", label, seen_offset,
                            real'(seen_offset) / 65536.0, model_offset, real'(model_offset) / 65536.0));
  end
  $display("%s: %s: SAMPLES +%0d (sync +%0d), STALE_DROP +%0d, LAST_OFFSET %0.3f ns, model %0.3f ns", test_name,
           label, later.servo_samples - prior.servo_samples, later.sync_samples - prior.sync_samples,
           later.stale - prior.stale, swr_offset_ns(later), real'(model_offset) / 65536.0);
  if (later.servo_samples - prior.servo_samples != 1 || later.sync_samples - prior.sync_samples != 1) begin
    inst[0].error($sformatf("%s: SAMPLES +%0d, sync SAMPLES +%0d, expected +1", label,
                            later.servo_samples - prior.servo_samples, later.sync_samples - prior.sync_samples));
  end
  swr_pairs_checked++;
endtask

// A pair across steps or domain resets adds no sample and leaves
// LAST_OFFSET, and a normal pair follows
task automatic swr_case(real gap_ns, swr_action_e action, int count, string label);
  swr_regs_t prior;
  swr_regs_t later;
  swr_pair_t pair;
  swr_read(prior);
  swr_pair(gap_ns, action, count, label, pair);
  swr_read(later);
  $display("%s: %s: SAMPLES +%0d (sync +%0d), STALE_DROP +%0d, RX_SYNC +%0d, DISCARD_STALE +%0d, FU_NO_MATCH +%0d, FU_TIMEOUT +%0d, LAST_OFFSET %0.3f -> %0.3f ns",
           test_name, label, later.servo_samples - prior.servo_samples, later.sync_samples - prior.sync_samples,
           later.stale - prior.stale, later.rx_sync - prior.rx_sync, later.discard_stale - prior.discard_stale,
           later.fu_no_match - prior.fu_no_match, later.fu_timeout - prior.fu_timeout, swr_offset_ns(prior),
           swr_offset_ns(later));
  if (later.servo_samples != prior.servo_samples || later.sync_samples != prior.sync_samples) begin
    inst[0].error($sformatf("%s: a sample was made from the Sync (SAMPLES +%0d, sync SAMPLES +%0d, STALE_DROP +%0d)",
                            label, later.servo_samples - prior.servo_samples,
                            later.sync_samples - prior.sync_samples, later.stale - prior.stale));
  end
  if (later.offset_lo != prior.offset_lo || later.offset_hi != prior.offset_hi) begin
    inst[0].error($sformatf("%s: LAST_OFFSET moved from %0.3f to %0.3f ns", label, swr_offset_ns(prior),
                            swr_offset_ns(later)));
  end

  // The domain reset cleared any pending Sync and the stale Sync is dropped, so the Follow_Up matches nothing
  if (action == SWR_RESETS_FROM_SOF) begin
    if (later.fu_no_match - prior.fu_no_match != 1 || later.discard_stale != prior.discard_stale) begin
      inst[0].error($sformatf("%s: FU_NO_MATCH +%0d and DISCARD_STALE +%0d, expected +1 and +0", label,
                              later.fu_no_match - prior.fu_no_match, later.discard_stale - prior.discard_stale));
    end
  end
  rel_after_tick(2000);
  swr_normal_pair($sformatf("pair after %s", label));
endtask

// Port 0 of instance 0 slave to the grandmaster, which sends a pair only
// when the test asks, the servo stepped to it and one normal pair checked
task automatic swr_setup(bit speed_1g);
  logic [31:0] steps;
  string speed;
  speed = "100 Mb/s";
  if (speed_1g) speed = "1 Gb/s";
  hops = 1;
  swr_pairs_checked = 0;
  build_line(1, 100.0);
  gm.enabled = 0;
  gm.set_timescale(PTP_EPOCH_SEC + 48'($urandom_range(1000)), real'($urandom_range(999_999_999)));
  set_oscillator(inst[0].osc, 50.0, 0.0);
  link[0].set_speed(speed_1g);
  inst[0].speed_1g[0] = speed_1g;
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
  wait_capable(0, 20_000.0, $sformatf("%s at %s", test_name, speed));
  apb_write(0, SET_FRAC(0), 0);
  apb_write(0, SET_NS(0), 32'(int'(SWR_STEP_NS)));
  apb_write(0, SET_SEC_LO(0), 0);
  apb_write(0, SET_SEC_HI(0), 0);

  // Pairs until the servo has stepped to the grandmaster, then one checked
  for (int n = 0; n < 6; n++) begin
    swr_pair_t pair;
    swr_pair(4000.0, SWR_NOTHING, 0, "first pairs", pair);
    apb_read(0, SERVO_STEPS(0), steps);
    rel_after_tick(2000);
    if (steps != 0 && n >= 2) break;
  end
  $display("%s: servo STEPS %0d after the first pairs at %s, time error %0.2f ns", test_name, steps, speed,
           inst[0].te_last);
  swr_normal_pair("pair before the cases");
endtask
