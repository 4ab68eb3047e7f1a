// Relayed bodies held across waits on a 100 Mb/s port

localparam int HOLD_SYNC_GAP = 3000;
localparam int HOLD_ANN_GAP = 4800;
localparam int HOLD_ANN_INTERVAL = 30000;
localparam int HOLD_ROUNDS = 16;
localparam int HOLD_EMPTY = -1;
localparam int HOLD_MAC_CYCLES = 1518 * 64 / 10;
localparam int HOLD_MAC_FAIR = 32;
localparam int HOLD_NP = (NP > 4) ? NP : 4;
localparam int HOLD_MASTERS = 3;
localparam int HOLD_ATTEMPTS = 4;
localparam int HOLD_POST_GROUP = 2000;
localparam int HOLD_POST_SETTLE = 400;
localparam int HOLD_RECORD_LATENCY = 400;
localparam int HOLD_RECORD_EARLY = 16;
localparam int HOLD_EVENT_MARGIN = 600;
localparam int HOLD_WAIT_GUARD = 400;
localparam int HOLD_WAIT_MAX = 20000;
// One upstream Announce per slot of a pathTrace store (parser, four queued and two BMCA descriptors,
// a commit per domain, a posted request and a build per port), so the allocation passes every slot
localparam int HOLD_BURST = 1 + 4 + 2 + 4 + 2 * NP;
localparam int HOLD_BURST_GAP = 200;
// Longest upstream Sync or Follow_Up on the 1 Gb/s wire, with its gap
localparam int HOLD_UPSTREAM_SYNC_CYCLES = 80;
localparam int HOLD_WAITING = 0;
localparam int HOLD_SENDING = 1;
localparam int HOLD_DONE = 2;

// One grandmaster data set as the slave port receives it
typedef struct {
  logic [7:0] flags1;
  logic [15:0] utc_offset;
  logic [7:0] prio1;
  logic [31:0] quality;
  logic [7:0] prio2;
  logic [63:0] gm_id;
  logic [15:0] steps;
  logic [7:0] time_source;
  logic [63:0] trace[$];
} hold_set_t;

// Follow_Up information TLV sent with an upstream pair
typedef struct {
  logic [15:0] gm_tbi;
  logic [95:0] gm_phase;
  logic [31:0] gm_freq;
  longint push;
} hold_tlv_t;

typedef struct {
  longint cycle;
  int set_index;
} hold_record_t;

hold_set_t hold_sets[2];
int hold_current;
hold_record_t hold_history[$];
hold_tlv_t hold_tlv[atw_fine_t];
longint hold_upstream_push[$];
logic [15:0] hold_up_seq;
bit hold_one_step_up;
bit hold_mac_on;
bit hold_stop;
longint hold_events[$];
longint hold_resets[$];

// Egress state per port
atw_fine_t hold_sync_egress[HOLD_NP][logic [15:0]];
bit hold_sync_has_fu[HOLD_NP][logic [15:0]];
bit hold_sync_seen[HOLD_NP];
logic [15:0] hold_sync_last[HOLD_NP];
longint hold_sync_last_sof[HOLD_NP];
bit hold_ann_seen[HOLD_NP];
logic [15:0] hold_ann_last[HOLD_NP];
longint hold_ann_last_sof[HOLD_NP];
longint hold_ann_last_post[HOLD_NP];
longint hold_mac_sof[HOLD_NP];
bit hold_in_mac[HOLD_NP];
longint hold_ann_sofs[HOLD_NP][$];
longint hold_ann_eofs[HOLD_NP][$];
int hold_checked[HOLD_NP][4];
int hold_overtaken[HOLD_NP];
int hold_sets_sent[HOLD_NP][2];
int hold_err_frames[HOLD_NP];

// Announce posts measured from TX_ANNOUNCE, one group per interval
logic [31:0] hold_tx_announce;
longint hold_poll_end;
longint hold_post_lo[$];
longint hold_post_hi[$];
int hold_post_count[$];
int hold_post_sent[$];
int hold_upstream_announces;
longint hold_burst_done;

// Coverage of the waits, per port, kind (0 data set change, 1 domain reset) and placement
int hold_landed[HOLD_NP][2][2];
int hold_burst_waited[HOLD_NP];
int hold_dropped;

function automatic logic [47:0] hold_src_mac(int p);
  return {16'h0002, inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)};
endfunction

// Compare a frame with the message the model expects, byte for byte
function automatic void hold_compare(int p, string what, atw_bytes_t frame, atw_msg_t expected, atw_msg_t got);
  string why;
  atw_frame_cfg_t cfg;
  atw_bytes_t want;
  cfg = atw_frame_default(ATW_ENC_L2);
  cfg.src_mac = hold_src_mac(p);
  if (!atw_msg_equal(expected, got, why)) begin
    inst[0].error($sformatf("port %0d %s seq %0d differs from the model in %s", p, what, got.seq, why));
    return;
  end
  want = atw_frame_bytes(expected, cfg);
  if (want.size() != frame.size()) begin
    inst[0].error($sformatf("port %0d %s seq %0d is %0d bytes, the model builds %0d", p, what, got.seq, frame.size(),
                            want.size()));
    return;
  end
  foreach (want[i]) begin
    if (want[i] != frame[i]) begin
      inst[0].error($sformatf("port %0d %s seq %0d byte %0d is %h, the model has %h", p, what, got.seq, i, frame[i],
                              want[i]));
      return;
    end
  end
endfunction

// Pick the peer delay state in force for a relayed correction and return the model value
function automatic bit hold_relay_model(atw_accepted_t entry, atw_fine_t egress, bit one_step, atw_ivl_t got,
                                        output atw_ivl_t model, output int rate);
  for (int k = entry.pd.size() - 1; k >= 0; k--) begin
    int rr;
    atw_ivl_t value;
    rr = atw_rate_ratio(entry.csro, entry.pd[k].nrr_eps);
    value = one_step ? atw_onestep_relay(entry.corr, rr, entry.pd[k].nrr_eps, entry.pd[k].mld, egress, entry.t_in)
                     : atw_relay_corr_spec(entry.corr, rr, entry.pd[k].nrr_eps, entry.pd[k].mld, egress, entry.t_in);
    if (got - value >= -TOLERANCE_LSB && got - value <= TOLERANCE_LSB) begin
      model = value;
      rate = rr;
      return 1;
    end
  end
  model = 0;
  rate = 0;
  return 0;
endfunction

// Origin, correction and TLV of a relayed Sync or Follow_Up, from its own upstream pair
function automatic bit hold_relay_fields(int p, string what, atw_msg_t got, atw_fine_t egress, bit one_step,
                                         longint sof, ref atw_msg_t expected);
  atw_fine_t origin;
  atw_accepted_t entry;
  atw_ivl_t model;
  int rate;
  origin = atw_wts_to_fine(got.origin);
  if (!inst[0].accepted.exists(8'd0) || !inst[0].accepted[8'd0].exists(origin) || !hold_tlv.exists(origin)) begin
    inst[0].error($sformatf("port %0d %s seq %0d carries origin %0d s %0d ns of no upstream pair the model accepted",
                            p, what, got.seq, got.origin[79:32], got.origin[31:0]));
    return 0;
  end
  entry = inst[0].accepted[8'd0][origin];
  if (egress <= entry.t_in) begin
    inst[0].error($sformatf("port %0d %s seq %0d relays an upstream Sync that arrived %0.1f ns after it left", p, what,
                            got.seq, fine_to_ns(entry.t_in - egress)));
    return 0;
  end
  if (!hold_relay_model(entry, egress, one_step, atw_ivl_t'(got.corr), model, rate)) begin
    inst[0].error($sformatf("port %0d %s seq %0d correction %0.4f ns matches no model value of its own upstream Sync",
                            p, what, got.seq, real'(atw_ivl_t'(got.corr)) / 65536.0));
    return 0;
  end

  // Count a relay whose upstream Sync was followed by a newer one before it left
  foreach (hold_upstream_push[i]) begin
    if (hold_upstream_push[i] > hold_tlv[origin].push && hold_upstream_push[i] < sof) begin
      hold_overtaken[p]++;
      break;
    end
  end
  expected.origin = got.origin;
  expected.corr = model;
  expected.fu_tlv = 1;
  expected.csro = rate;
  expected.gm_tbi = hold_tlv[origin].gm_tbi;
  expected.gm_phase = hold_tlv[origin].gm_phase;
  expected.gm_freq = hold_tlv[origin].gm_freq;
  return 1;
endfunction

// A domain reset between two frames lets a sequence start again
function automatic bit hold_reset_between(longint first, longint last);
  foreach (hold_resets[i]) if (hold_resets[i] > first && hold_resets[i] < last) return 1;
  return 0;
endfunction

// Data sets in force at some time between two cycles
function automatic void hold_sets_between(longint first, longint last, output bit allowed[2]);
  int in_force;
  allowed[0] = 0;
  allowed[1] = 0;
  in_force = HOLD_EMPTY;
  foreach (hold_history[i]) begin
    if (hold_history[i].cycle <= first) in_force = hold_history[i].set_index;
    else if (hold_history[i].cycle <= last && hold_history[i].set_index != HOLD_EMPTY) begin
      allowed[hold_history[i].set_index] = 1;
    end
  end
  if (in_force != HOLD_EMPTY) allowed[in_force] = 1;
endfunction

function automatic atw_msg_t hold_announce_of(int p, int set_index, atw_msg_t got);
  atw_msg_t msg;
  hold_set_t set;
  set = hold_sets[set_index];
  msg = atw_msg_default(`ATW_MSG_ANNOUNCE);
  msg.domain_num = 0;
  msg.flags = {got.flags[15:8], set.flags1};
  msg.src_id = inst[0].port_identity(p);
  msg.seq = got.seq;
  msg.log_int = 8'(LOG_ANNOUNCE);
  msg.utc_offset = set.utc_offset;
  msg.prio1 = set.prio1;
  msg.quality = set.quality;
  msg.prio2 = set.prio2;
  msg.gm_id = set.gm_id;
  msg.steps = set.steps + 16'd1;
  msg.time_source = set.time_source;
  msg.trace_tlv = 1;
  msg.trace_len = set.trace.size() + 1;
  foreach (set.trace[k]) msg.trace[k] = set.trace[k];
  msg.trace[set.trace.size()] = inst[0].clock_id;
  return msg;
endfunction

// Latest post group that can hold the request of a frame starting at sof
function automatic int hold_post_of(longint sof);
  for (int g = hold_post_lo.size() - 1; g >= 0; g--) if (hold_post_lo[g] + 20 < sof) return g;
  return -1;
endfunction

// Check an Announce against the data set in force when its request was posted
function automatic void hold_check_announce(int p, atw_bytes_t frame, atw_msg_t got, longint sof);
  bit allowed[2];
  int g;
  int matched;
  string why;
  string first_why;
  g = hold_post_of(sof);
  if (g < 0 || sof - hold_post_hi[g] > HOLD_WAIT_MAX) begin
    inst[0].error($sformatf("port %0d Announce seq %0d at cycle %0d follows no Announce queued in the %0d cycles before it",
                            p, got.seq, sof, HOLD_WAIT_MAX));
    return;
  end
  if ((hold_post_sent[g] >> p) & 1) begin
    inst[0].error($sformatf("port %0d Announce seq %0d is a second Announce for the post near cycle %0d", p, got.seq,
                            hold_post_lo[g]));
  end
  hold_post_sent[g] = hold_post_sent[g] | (1 << p);

  // Allow only the sets the BMCA can hold between the first and last post of the group
  hold_sets_between(hold_post_lo[g] - HOLD_RECORD_LATENCY, hold_post_hi[g] + HOLD_RECORD_EARLY, allowed);
  matched = -1;
  first_why = "";
  for (int s = 0; s < 2; s++) begin
    atw_msg_t expected;
    if (!allowed[s]) continue;
    expected = hold_announce_of(p, s, got);
    if (atw_msg_equal(expected, got, why)) begin
      matched = s;
      hold_compare(p, "Announce", frame, expected, got);
    end else if (first_why == "") begin
      first_why = $sformatf(", differs from %s in %s", s ? "B" : "A", why);
    end
  end
  hold_checked[p][3]++;
  if (matched < 0) begin
    inst[0].error($sformatf("port %0d Announce seq %0d (grandmaster %h, priority1 %0d, %0d pathTrace entries) is not the data set in force at its post between cycles %0d and %0d (A %0d, B %0d%s)",
                            p, got.seq, got.gm_id, got.prio1, got.trace_len, hold_post_lo[g], hold_post_hi[g],
                            allowed[0], allowed[1], first_why));
    return;
  end
  hold_sets_sent[p][matched]++;
  if (got.flags[`ATW_FLAG_TWO_STEP]) inst[0].error($sformatf("port %0d Announce with twoStepFlag set", p));

  // Expect consecutive sequenceIds, except across a domain reset between the two posts
  if (hold_ann_seen[p] && got.seq != hold_ann_last[p] + 16'd1 &&
      !hold_reset_between(hold_ann_last_post[p], hold_post_hi[g] + HOLD_RECORD_EARLY)) begin
    inst[0].error($sformatf("port %0d Announce seq %0d after %0d", p, got.seq, hold_ann_last[p]));
  end
  hold_ann_seen[p] = 1;
  hold_ann_last[p] = got.seq;
  hold_ann_last_post[p] = hold_post_lo[g];
endfunction

// Check every frame of a master port against the model
task automatic hold_monitor(int p);
  atw_bytes_t frame;
  longint cycle;
  int phase;
  real edge_ns;
  real depart_ns;
  atw_fine_t tod[ND];
  atw_parsed_t parsed;
  atw_msg_t got;
  atw_msg_t expected;
  atw_fine_t egress;
  bit err;
  forever begin
    review_next_tx(p, frame, cycle, phase, edge_ns, depart_ns, tod, err);
    if (!inst[0].local_valid) continue;

    // Fail a frame cut with err, because no port is reset in this test
    if (err) begin
      hold_err_frames[p]++;
      inst[0].error($sformatf("port %0d frame at cycle %0d ended with err", p, cycle));
      continue;
    end
    parsed = atw_parse(frame);
    if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2) continue;
    got = parsed.msg;
    egress = inst[0].egress_ts(p, cycle, phase);
    case (got.msg_type)
      `ATW_MSG_SYNC: begin
        expected = atw_msg_default(`ATW_MSG_SYNC);
        expected.flags = got.flags;
        expected.src_id = inst[0].port_identity(p);
        expected.seq = got.seq;
        expected.log_int = 8'(LOG_SYNC);
        if (hold_sync_seen[p] && shortint'(got.seq - hold_sync_last[p]) <= 0 &&
            !hold_reset_between(hold_sync_last_sof[p] - HOLD_WAIT_MAX, cycle)) begin
          inst[0].error($sformatf("port %0d Sync seq %0d after %0d", p, got.seq, hold_sync_last[p]));
        end
        hold_sync_seen[p] = 1;
        hold_sync_last[p] = got.seq;
        hold_sync_last_sof[p] = cycle;
        if (got.flags[`ATW_FLAG_TWO_STEP]) begin
          expected.corr = got.corr;
          hold_sync_egress[p][got.seq] = egress;
          hold_sync_has_fu[p][got.seq] = 0;
          hold_checked[p][0]++;
          hold_compare(p, "two-step Sync", frame, expected, got);
        end else begin
          expected.flags[`ATW_FLAG_TWO_STEP] = 1'b0;
          if (hold_relay_fields(p, "one-step Sync", got, egress, 1, cycle, expected)) begin
            hold_checked[p][1]++;
            hold_compare(p, "one-step Sync", frame, expected, got);
          end
        end
      end
      `ATW_MSG_FOLLOW_UP: begin
        expected = atw_msg_default(`ATW_MSG_FOLLOW_UP);
        expected.flags = got.flags;
        expected.src_id = inst[0].port_identity(p);
        expected.seq = got.seq;
        expected.log_int = 8'(LOG_SYNC);
        if (!hold_sync_egress[p].exists(got.seq) || hold_sync_has_fu[p][got.seq]) begin
          inst[0].error($sformatf("port %0d Follow_Up seq %0d follows no two-step Sync of its own, or a second time", p,
                                  got.seq));
          continue;
        end
        hold_sync_has_fu[p][got.seq] = 1;
        if (hold_relay_fields(p, "Follow_Up", got, hold_sync_egress[p][got.seq], 0, cycle, expected)) begin
          hold_checked[p][2]++;
          hold_compare(p, "Follow_Up", frame, expected, got);
        end
      end
      `ATW_MSG_ANNOUNCE: hold_check_announce(p, frame, got, cycle);
      default: ;
    endcase
  end
endtask

// Follow the PHY TX frames of a port so a test step knows what is on the wire
task automatic hold_wire_watch(int p);
  bit in_frame;
  bit is_mac;
  bit is_announce;
  int beats;
  longint sof;
  forever begin
    @(negedge clk[0]);
    #1;
    if (inst[0].vif.phy_tx_valid[p] !== 1'b1 || inst[0].vif.phy_tx_ready[p] !== 1'b1) continue;
    if (inst[0].vif.phy_tx_sof[p]) begin
      in_frame = 1;
      sof = inst[0].cycle;
      beats = 0;
      is_mac = 0;
      is_announce = 0;
    end
    if (!in_frame) continue;
    beats++;
    if (beats == 7) is_mac = inst[0].vif.phy_tx_data[16*p+:16] != 16'h88F7;
    if (beats == 8 && !is_mac && inst[0].vif.phy_tx_data[16*p+8+:4] == `ATW_MSG_ANNOUNCE) begin
      is_announce = 1;
      hold_ann_sofs[p].push_back(sof);
      hold_ann_eofs[p].push_back(-1);
    end
    if (beats == 8 && is_mac) begin
      hold_in_mac[p] = 1;
      hold_mac_sof[p] = sof;
    end
    if (inst[0].vif.phy_tx_eof[p]) begin
      in_frame = 0;
      if (is_mac) hold_in_mac[p] = 0;
      if (is_announce) hold_ann_eofs[p][hold_ann_eofs[p].size()-1] = inst[0].cycle;
    end
  end
endtask

// Upstream Sync and Follow_Up pairs, or one-step Syncs, with their own TLV values
task automatic hold_sync_driver();
  atw_msg_t msg;
  atw_msg_t follow_up;
  atw_fine_t origin;
  logic [79:0] wts;
  hold_tlv_t tlv;
  real depart;
  while (!hold_stop) begin
    hold_up_seq++;
    msg = gm.new_msg(`ATW_MSG_SYNC);
    msg.seq = hold_up_seq;
    msg.log_int = 8'(LOG_SYNC);
    tlv.gm_tbi = hold_up_seq;
    tlv.gm_phase = {32'(hold_up_seq), 32'hA5A5_0000, 32'(hold_up_seq * 3)};
    tlv.gm_freq = 32'(hold_up_seq) * 32'd7;
    if (hold_one_step_up) begin
      msg.flags[`ATW_FLAG_TWO_STEP] = 1'b0;
      msg.fu_tlv = 1;
      msg.csro = 32'(hold_up_seq) * 32'd11;
      msg.gm_tbi = tlv.gm_tbi;
      msg.gm_phase = tlv.gm_phase;
      msg.gm_freq = tlv.gm_freq;
      wait_until_ns(gm.tx_wire.free_ns - gm.tx_wire.delay_ns);
      origin = gm.osc.local_fine(now_ns());
      wts = atw_fine_to_wts(origin);
      msg.origin = wts;
      msg.corr = atw_fine_to_ivl(origin - atw_wts_to_fine(wts)) + 64'sd3_000_000;
      tlv.push = inst[0].cycle;
      hold_tlv[atw_wts_to_fine(wts)] = tlv;
      gm.send_raw(gm.frame_of(msg), 0, 0.0, depart);
    end else begin
      tlv.push = inst[0].cycle;
      gm.send_raw(gm.frame_of(msg), 0, 0.0, depart);
      origin = gm.osc.local_fine(depart);
      wts = atw_fine_to_wts(origin);
      hold_tlv[atw_wts_to_fine(wts)] = tlv;
      wait_ns(1500.0);
      follow_up = gm.new_msg(`ATW_MSG_FOLLOW_UP);
      follow_up.seq = hold_up_seq;
      follow_up.log_int = 8'(LOG_SYNC);
      follow_up.origin = wts;
      follow_up.corr = atw_fine_to_ivl(origin - atw_wts_to_fine(wts)) + 64'sd2_000_000;
      follow_up.csro = 32'(hold_up_seq) * 32'd13;
      follow_up.gm_tbi = tlv.gm_tbi;
      follow_up.gm_phase = tlv.gm_phase;
      follow_up.gm_freq = tlv.gm_freq;
      gm.send_raw(gm.frame_of(follow_up), 0, 0.0, depart);
    end
    hold_upstream_push.push_back(inst[0].cycle);
    while (hold_upstream_push.size() > 64) void'(hold_upstream_push.pop_front());
    wait_ns(real'(HOLD_SYNC_GAP) * 12.5 - 1500.0);
  end
endtask

// Upstream Announce of one data set
function automatic atw_msg_t hold_upstream_msg(hold_set_t set);
  atw_msg_t msg;
  msg = gm.new_msg(`ATW_MSG_ANNOUNCE);
  msg.log_int = 8'(LOG_ANNOUNCE);
  msg.flags[7:0] = set.flags1;
  msg.utc_offset = set.utc_offset;
  msg.prio1 = set.prio1;
  msg.quality = set.quality;
  msg.prio2 = set.prio2;
  msg.gm_id = set.gm_id;
  msg.steps = set.steps;
  msg.time_source = set.time_source;
  msg.trace_len = set.trace.size();
  foreach (set.trace[k]) msg.trace[k] = set.trace[k];
  return msg;
endfunction

// Cycles from the arrival of an upstream Announce of a set to the arrival of the next one
function automatic longint hold_announce_cycles(hold_set_t set);
  return longint'((real'(gm.frame_of(hold_upstream_msg(set)).size() + 8) * 8.0 + gm.tx_wire.delay_ns) / 12.5) + 1;
endfunction

// Cycles from a data set change to the arrival of the last Announce of its burst
function automatic longint hold_burst_cycles(hold_set_t set);
  longint total;
  total = (HOLD_BURST + 1) * hold_announce_cycles(set) + HOLD_BURST * HOLD_BURST_GAP;

  // Add the upstream Syncs, Follow_Ups and periodic Announces that can hold the wire meanwhile
  total += (total / HOLD_SYNC_GAP + 1) * 2 * HOLD_UPSTREAM_SYNC_CYCLES;
  return total + (total / HOLD_ANN_GAP + 1) * hold_announce_cycles(set);
endfunction

// Upstream Announce of the current data set
task automatic hold_send_announce();
  atw_msg_t msg;
  hold_record_t record;
  real depart;
  msg = hold_upstream_msg(hold_sets[hold_current]);
  gm.announce_seq++;
  msg.seq = gm.announce_seq;
  gm.send_raw(gm.frame_of(msg), 0, 0.0, depart);
  hold_upstream_announces++;

  // Take the set as recorded when its frame has arrived
  wait_ns(real'(gm.frame_of(msg).size() + 8) * 8.0 + gm.tx_wire.delay_ns);
  record.cycle = inst[0].cycle;
  record.set_index = hold_current;
  hold_history.push_back(record);
endtask

task automatic hold_announce_driver();
  while (!hold_stop) begin
    hold_send_announce();
    wait_ns(real'(HOLD_ANN_GAP) * 12.5);
  end
endtask

// Keep maximum-length MAC frames waiting on the 100 Mb/s ports
task automatic hold_mac_feeder(int p);
  int serial;
  serial = 0;
  while (hold_mac_on) begin
    if (inst[0].mac_queue[p].size() == 0) begin
      inst[0].mac_send(p, inst[0].mac_data_frame(p, 1518, 5000 + serial));
      serial++;
    end
    wait_cycles(0, 100);
  end
endtask

function automatic hold_set_t hold_make_set(logic [63:0] gm_id, int entries, logic [7:0] prio1, logic [7:0] flags1,
                                            logic [7:0] time_source, logic [15:0] steps, logic [15:0] utc);
  hold_set_t set;
  set.flags1 = flags1;
  set.utc_offset = utc;
  set.prio1 = prio1;
  set.quality = {8'd6, 8'h21 + prio1[1:0], 16'h4E5D ^ {8'd0, prio1}};
  set.prio2 = prio1 + 8'd3;
  set.gm_id = gm_id;
  set.steps = steps;
  set.time_source = time_source;
  set.trace.delete();
  set.trace.push_back(gm_id);
  // Keep every entry clear of CLOCK_ID, which would make the Announce a loop
  for (int k = 1; k < entries; k++) set.trace.push_back({gm_id[63:24], gm_id[15:8], 16'(k)});
  foreach (set.trace[k]) begin
    if (set.trace[k] == inst[0].clock_id) inst[0].error($sformatf("pathTrace entry %0d of %h is CLOCK_ID", k, gm_id));
  end
  return set;
endfunction

// Read TX_ANNOUNCE once and group its increments into the posts of one interval
task automatic hold_poll();
  logic [31:0] value;
  longint previous_end;
  int added;
  previous_end = hold_poll_end;
  apb_read(0, BMCA_REG(0, 'h74), value);
  hold_poll_end = inst[0].cycle;
  if (value == hold_tx_announce) return;
  added = int'(value - hold_tx_announce);
  hold_tx_announce = value;
  if (hold_post_lo.size() == 0 || previous_end - hold_post_hi[hold_post_hi.size()-1] > HOLD_POST_GROUP) begin
    hold_post_lo.push_back(previous_end - 4);
    hold_post_hi.push_back(hold_poll_end);
    hold_post_count.push_back(added);
    hold_post_sent.push_back(0);
  end else begin
    hold_post_hi[hold_post_hi.size()-1] = hold_poll_end;
    hold_post_count[hold_post_count.size()-1] += added;
  end
endtask

task automatic hold_poll_until(longint cycle);
  while (inst[0].cycle < cycle) hold_poll();
endtask

// Where the Announce of the post at cycle lo on port p stood at cycle at
function automatic int hold_state(int p, longint lo, longint at, output longint sof);
  sof = -1;
  for (int k = 0; k < hold_ann_sofs[p].size(); k++) begin
    if (hold_ann_sofs[p][k] < lo) continue;
    sof = hold_ann_sofs[p][k];
    if (sof > at) return HOLD_WAITING;
    if (hold_ann_eofs[p][k] < 0 || hold_ann_eofs[p][k] > at) return HOLD_SENDING;
    return HOLD_DONE;
  end
  return HOLD_WAITING;
endfunction

// Switch the upstream data set, then send a store's worth of Announces of it while the old one waits
task automatic hold_change(bit burst);
  hold_current = 1 - hold_current;
  hold_burst_done = -1;
  fork
    begin
      hold_send_announce();
      if (burst) begin
        for (int k = 0; k < HOLD_BURST; k++) begin
          wait_cycles(0, HOLD_BURST_GAP);
          hold_send_announce();
        end
        hold_burst_done = inst[0].cycle;
      end
    end
  join_none
endtask

// Place one BMCA change or domain reset in the Announce of one post on the target port
task automatic hold_try(int round, int target, bit reset_kind, bit sending, bit last, output bit reached);
  int g;
  int groups;
  int state[HOLD_NP];
  longint lo;
  longint hi;
  longint limit;
  longint lower;
  longint upper;
  longint at;
  longint sof;
  longint burst_length;
  bit burst;
  reached = 0;

  // Wait for the posts of the next interval
  groups = hold_post_lo.size();
  limit = inst[0].cycle + 2 * HOLD_ANN_INTERVAL + HOLD_WAIT_MAX;
  while (hold_post_lo.size() == groups && inst[0].cycle < limit) hold_poll();
  if (hold_post_lo.size() == groups) begin
    $display("tx_body_hold: round %0d, no Announce queued in %0d cycles", round, limit - inst[0].cycle);
    return;
  end
  g = hold_post_lo.size() - 1;
  hold_poll_until(hold_post_lo[g] + HOLD_POST_SETTLE);
  lo = hold_post_lo[g];
  hi = hold_post_hi[g];
  if (hold_post_count[g] != HOLD_MASTERS) begin
    $display("tx_body_hold: round %0d, %0d Announces queued near cycle %0d, not one per master port", round,
             hold_post_count[g], lo);
    return;
  end

  // Pick a cycle inside the MAC frame ahead of the waiting Announce, or inside the Announce
  burst = 0;
  if (!sending) begin
    if (hold_state(target, lo, inst[0].cycle, sof) != HOLD_WAITING || !hold_in_mac[target]) begin
      $display("tx_body_hold: round %0d, port %0d sends its Announce without a wait", round, target);
      return;
    end
    lower = hi + HOLD_EVENT_MARGIN;
    if (lower < inst[0].cycle) lower = inst[0].cycle;
    upper = hold_mac_sof[target] + HOLD_MAC_CYCLES - HOLD_WAIT_GUARD;

    // Finish the burst before the MAC frame ends, because the Announce can follow the MAC frame at once
    burst_length = hold_burst_cycles(hold_sets[1 - hold_current]);
    burst = !reset_kind && upper - burst_length >= lower;
    if (!reset_kind && !burst && !last) begin
      $display("tx_body_hold: round %0d, the MAC frame on port %0d leaves no room for %0d cycles of upstream Announces",
               round, target, burst_length);
      return;
    end
    if (burst) upper -= burst_length;
  end else begin
    limit = hi + HOLD_WAIT_MAX;
    while (hold_state(target, lo, inst[0].cycle, sof) == HOLD_WAITING && inst[0].cycle < limit) hold_poll();
    if (sof < 0) begin
      $display("tx_body_hold: round %0d, port %0d sent no Announce after the post near cycle %0d", round, target, lo);
      return;
    end
    lower = sof + 60;
    if (lower < hi + HOLD_EVENT_MARGIN) lower = hi + HOLD_EVENT_MARGIN;
    upper = sof + 1000;
  end
  if (upper < lower) begin
    $display("tx_body_hold: round %0d, the %s on port %0d leaves no room for the event", round,
             sending ? "Announce" : "MAC frame", target);
    return;
  end
  hold_poll_until(lower + longint'($urandom_range(int'(upper - lower))));
  at = inst[0].cycle;
  hold_events.push_back(at);
  if (reset_kind) begin
    hold_record_t record;
    hold_resets.push_back(at);
    record.cycle = at;
    record.set_index = HOLD_EMPTY;
    hold_history.push_back(record);
    apb_write(0, DOM_RESET, 32'h1);
    apb_write(0, DOM_RESET, 32'h0);
  end else begin
    hold_change(burst);
  end

  // Classify the event on every 100 Mb/s port once its Announce has left or can no longer leave
  limit = hi + HOLD_WAIT_MAX;
  for (int p = 1; p < 3; p++) begin
    while (hold_state(p, lo, inst[0].cycle, sof) != HOLD_DONE && inst[0].cycle < limit) hold_poll();
    state[p] = hold_state(p, lo, at, sof);
    if (state[p] != HOLD_DONE) hold_landed[p][reset_kind][state[p]]++;
    if (burst && state[p] == HOLD_WAITING && sof >= 0) begin
      while (hold_burst_done < 0 && inst[0].cycle < limit) hold_poll();
      if (hold_burst_done >= 0 && hold_burst_done < sof) hold_burst_waited[p]++;
    end
  end
  reached = state[target] == (sending ? HOLD_SENDING : HOLD_WAITING);
  $display("tx_body_hold: round %0d, %s %0d cycles after the posts of cycles %0d to %0d, port 1 %s, port 2 %s, upstream %s%s",
           round, reset_kind ? "domain reset" : "data set change", at - hi, lo, hi,
           state[1] == HOLD_WAITING ? "waiting" : (state[1] == HOLD_SENDING ? "sending" : "done"),
           state[2] == HOLD_WAITING ? "waiting" : (state[2] == HOLD_SENDING ? "sending" : "done"),
           hold_one_step_up ? "one-step" : "two-step", burst ? $sformatf(", %0d more Announces follow", HOLD_BURST) : "");
endtask

// One round: target port and placement fixed, tried over a few intervals
task automatic hold_round(int round);
  bit reset_kind;
  bit sending;
  bit reached;
  int target;
  reset_kind = (round / 2) % 2 == 1;
  sending = round % 2 == 1;
  target = 1 + (round / 4) % 2;
  hold_one_step_up = round >= HOLD_ROUNDS / 2;
  for (int attempt = 0; attempt < HOLD_ATTEMPTS; attempt++) begin
    hold_try(round, target, reset_kind, sending, attempt == HOLD_ATTEMPTS - 1, reached);
    if (reached) return;
  end
  $display("tx_body_hold: round %0d, %s not placed %s on port %0d in %0d tries", round,
           reset_kind ? "domain reset" : "data set change", sending ? "in a sending Announce" : "in a wait", target,
           HOLD_ATTEMPTS);
endtask

task automatic test_tx_body_hold();
  logic [31:0] role;
  logic [31:0] status;
  atw_node nodes[HOLD_NP];
  start_watchdog(3_000_000);
  hops = 1;
  build_line(1, 100.0);
  gm.enabled = 0;
  partner.pdelay_interval_ns = 200_000.0;
  hold_sets[0] = hold_make_set(64'h00_1B_19_FF_FE_00_0A_A0, 30, 8'd100, 8'h08, 8'h20, 16'd2, 16'd37);
  hold_sets[1] = hold_make_set(64'h00_1B_19_FF_FE_00_0B_B0, 13, 8'd50, 8'h48, 8'h10, 16'd0, 16'd36);
  hold_current = 0;
  hold_up_seq = 16'd40000;
  hold_one_step_up = 0;
  hold_stop = 0;
  hold_mac_on = 0;
  hold_upstream_announces = 0;
  hold_burst_done = -1;
  hold_dropped = 0;
  hold_poll_end = 0;
  for (int p = 0; p < HOLD_NP; p++) begin
    hold_sync_seen[p] = 0;
    hold_ann_seen[p] = 0;
    hold_ann_last_post[p] = 0;
    hold_in_mac[p] = 0;
    hold_overtaken[p] = 0;
    hold_err_frames[p] = 0;
    hold_burst_waited[p] = 0;
    for (int k = 0; k < 2; k++) for (int w = 0; w < 2; w++) hold_landed[p][k][w] = 0;
    for (int k = 0; k < 4; k++) hold_checked[p][k] = 0;
    hold_sets_sent[p][0] = 0;
    hold_sets_sent[p][1] = 0;
  end
  if (NP < 4) inst[0].error($sformatf("tx_body_hold needs four ports, the build has %0d", NP));

  // Ports 1 and 2 run at 100 Mb/s, port 2 one-step, port 3 idle at 1 Gb/s
  for (int p = 2; p < 4 && p < NP; p++) begin
    atw_link side;
    side = new($sformatf("side%0d", p));
    side.set_delay(100.0, 0.0);
    side.down.to_model = 1;
    nodes[p] = new($sformatf("neighbour%0d", p), 64'h00_1B_19_FF_FE_00_0F_00 | 64'(p));
    nodes[p].rx_wire = side.down;
    nodes[p].tx_wire = side.up;
    nodes[p].link_mean_ns = 100.0;
    inst[0].tx_wire[p] = side.down;
    inst[0].rx_wire[p] = side.up;
    inst[0].link_up[p] = 1;
    inst[0].master_port[p] = 1;
    if (p == 2) begin
      side.set_speed(0);
      inst[0].speed_1g[p] = 0;
    end
    nodes[p].run();
  end
  link[1].set_speed(0);
  inst[0].speed_1g[1] = 0;
  onestep_clear_counts();
  power_up(1);
  configure(0);
  role = ROLE_SLAVE;
  for (int p = 1; p < 4 && p < NP; p++) role |= ROLE_MASTER << (2 * p);
  for (int p = 2; p < 4 && p < NP; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), hold_src_mac(p) & 32'hFFFF_FFFF);
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  apb_write(0, PORT_ROLE(0), role);
  apb_write(0, ANN_INTERVAL(0), HOLD_ANN_INTERVAL);
  apb_write(0, ANN_RECEIPT_TIMEOUT(0), 10 * HOLD_ANN_INTERVAL);
  apb_write(0, SYNC_RECEIPT_TIMEOUT(0), 20 * HOLD_SYNC_GAP);
  apb_write(0, PD_TIMEOUT, 6000);
  apb_write(0, PD_INTERVAL, 12000);
  for (int p = 1; p < 3; p++) apb_write(0, PORT_REG(p, 'h208), HOLD_MAC_FAIR);
  onestep_configure(0, 2, 1, 0, 0);
  gm.run();
  partner.run();
  fork
    onestep_signal(nodes[2], 100_000.0, 1);
    hold_sync_driver();
  join_none
  for (int p = 1; p < 4 && p < NP; p++) begin
    automatic int port = p;
    fork
      hold_monitor(port);
      hold_wire_watch(port);
    join_none
  end

  // Settle peer delay, then lengthen its timeout for ports that wait behind MAC frames
  wait_ns(500_000.0);
  for (int p = 0; p < 4 && p < NP; p++) begin
    apb_read(0, PD_STATUS(p), status);
    if (!status[0]) inst[0].error($sformatf("port %0d not asCapable after 500 us", p));
  end
  apb_read(0, SYNC_ONE_STEP_OPER(0), status);
  if (!status[2]) inst[0].error($sformatf("port 2 not one-step, ONE_STEP_OPER %h", status));
  apb_write(0, PD_TIMEOUT, 25000);
  apb_write(0, PD_INTERVAL, 30000);
  hold_mac_on = 1;
  fork
    hold_mac_feeder(1);
    hold_mac_feeder(2);
  join_none
  wait_cycles(0, 12000);

  // Start the upstream Announces only now, so every Announce post is seen in TX_ANNOUNCE
  apb_read(0, BMCA_REG(0, 'h74), hold_tx_announce);
  hold_poll_end = inst[0].cycle;
  if (hold_tx_announce != 0) inst[0].error($sformatf("TX_ANNOUNCE reads %0d before any upstream Announce", hold_tx_announce));
  fork
    hold_announce_driver();
  join_none

  // Place a data set change and a domain reset in the waits, two-step upstream then one-step
  for (int round = 0; round < HOLD_ROUNDS; round++) hold_round(round);
  hold_poll_until(inst[0].cycle + HOLD_ANN_INTERVAL);
  hold_stop = 1;
  hold_mac_on = 0;
  hold_poll_until(inst[0].cycle + HOLD_ANN_INTERVAL);

  // Require one Announce per master port for every post, unless a domain reset met it
  for (int g = 0; g < hold_post_lo.size(); g++) begin
    if (hold_post_hi[g] + HOLD_WAIT_MAX > inst[0].cycle) continue;
    if (hold_post_count[g] != HOLD_MASTERS) begin
      inst[0].error($sformatf("%0d Announces queued near cycle %0d, expected one per master port", hold_post_count[g],
                              hold_post_lo[g]));
    end
    for (int p = 1; p < 4; p++) begin
      if ((hold_post_sent[g] >> p) & 1) continue;
      if (hold_reset_between(hold_post_lo[g] - HOLD_RECORD_EARLY, hold_post_hi[g] + HOLD_WAIT_MAX)) hold_dropped++;
      else inst[0].error($sformatf("port %0d never sent the Announce queued near cycle %0d", p, hold_post_lo[g]));
    end
  end

  // Require every upstream Announce to have qualified
  begin
    logic [31:0] received;
    logic [31:0] discarded[3];
    logic [31:0] trace_drop;
    apb_read(0, BMCA_REG(0, 'h60), received);
    for (int k = 0; k < 3; k++) apb_read(0, BMCA_REG(0, 'h64 + 4 * k), discarded[k]);
    apb_read(0, PORT_REG(0, 'h38), trace_drop);
    $display("tx_body_hold: %0d upstream Announces sent, RX_ANNOUNCE %0d, DISCARD_STEPS %0d, DISCARD_OWN %0d, DISCARD_LOOP %0d, RX_TRACE_DROP %0d, %0d posts",
             hold_upstream_announces, received, discarded[0], discarded[1], discarded[2], trace_drop, hold_post_lo.size());
    if (received != hold_upstream_announces) inst[0].error("RX_ANNOUNCE differs from the upstream Announces sent");
    if (discarded[0] != 0 || discarded[1] != 0 || discarded[2] != 0) inst[0].error("an upstream Announce was discarded");
  end

  // Report and require the cases to have been reached
  for (int p = 1; p < 4; p++) begin
    $display("tx_body_hold: port %0d checked %0d two-step Syncs, %0d one-step Syncs, %0d Follow_Ups, %0d Announces (%0d of A, %0d of B), %0d relays overtaken by a newer upstream Sync",
             p, hold_checked[p][0], hold_checked[p][1], hold_checked[p][2], hold_checked[p][3],
             hold_sets_sent[p][0], hold_sets_sent[p][1], hold_overtaken[p]);
  end
  for (int p = 1; p < 3; p++) begin
    $display("tx_body_hold: port %0d data set change while waiting %0d (%0d with %0d more Announces before it left), while sending %0d; domain reset while waiting %0d, while sending %0d",
             p, hold_landed[p][0][HOLD_WAITING], hold_burst_waited[p], HOLD_BURST, hold_landed[p][0][HOLD_SENDING],
             hold_landed[p][1][HOLD_WAITING], hold_landed[p][1][HOLD_SENDING]);
  end
  $display("tx_body_hold: %0d queued Announces not sent after a domain reset", hold_dropped);
  if (hold_checked[1][2] < 20) inst[0].error("fewer than 20 relayed Follow_Ups checked on port 1");
  if (hold_checked[2][1] < 20) inst[0].error("fewer than 20 one-step Syncs checked on port 2");
  if (hold_overtaken[1] == 0) inst[0].error("no Follow_Up on port 1 left after a newer upstream Sync had arrived");
  if (hold_overtaken[2] == 0) inst[0].error("no one-step Sync on port 2 left after a newer upstream Sync had arrived");
  for (int p = 1; p < 4; p++) begin
    if (hold_sets_sent[p][0] == 0 || hold_sets_sent[p][1] == 0) inst[0].error($sformatf("port %0d did not relay both data sets", p));
  end
  for (int p = 1; p < 3; p++) begin
    for (int k = 0; k < 2; k++) begin
      for (int w = 0; w < 2; w++) begin
        if (hold_landed[p][k][w] == 0) begin
          inst[0].error($sformatf("port %0d: no %s landed while an Announce %s", p, k ? "domain reset" : "data set change",
                                  w == HOLD_SENDING ? "was sent" : "waited"));
        end
      end
    end
  end
  if (hold_burst_waited[1] + hold_burst_waited[2] == 0) begin
    inst[0].error("no Announce waited across a data set change and the upstream Announces after it");
  end
  finish(1);
endtask
