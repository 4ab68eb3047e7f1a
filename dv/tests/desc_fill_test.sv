// Descriptor classes filled at line rate with resets after frame ends

localparam int DFILL_REQ = 0;
localparam int DFILL_PAIR = 1;
localparam int DFILL_ANNOUNCE = 2;
localparam int DFILL_ONE_STEP = 3;
localparam int DFILL_SIGNALING = 4;
localparam int DFILL_CLASSES = `ATW_NUM_CLASSES;
localparam int DFILL_DOMAINS = (ND > 1) ? 2 : 1;
localparam int DFILL_ITEMS = 12;

// One descriptor-making frame seen on PHY RX
typedef struct {
  int port;
  int class_index;
  int domain;
  logic [3:0] msg_type;
  logic [15:0] seq;
  longint sof;
  longint eof;
  atw_fine_t t2;
  logic [79:0] src;
  atw_fine_t origin;
  bit has_origin;
} dfill_frame_t;

// Cycles in which a reset is high, both ends included
typedef struct {
  int target;
  longint first;
  longint last;
} dfill_window_t;

typedef struct {
  longint frames[NP];
  longint good[NP];
  longint drop[NP * DFILL_CLASSES];
  longint epoch[NP];
  longint pd_taken[NP];
  longint sync_taken[DFILL_DOMAINS];
  longint announce_taken[DFILL_DOMAINS];
} dfill_counts_t;

atw_node dfill_sender[NP];
logic [15:0] dfill_seq[NP];
logic [15:0] dfill_sync_seq[DFILL_DOMAINS];
dfill_frame_t dfill_frames[$];
dfill_frame_t dfill_recent[NP][$];
dfill_window_t dfill_port_windows[$];
dfill_window_t dfill_dom_windows[$];
longint dfill_rx_frames[NP];
longint dfill_last_eof;
longint dfill_last_long_eof;
int dfill_sofs;
bit dfill_in_frame[NP];
atw_fine_t dfill_origin_of[DFILL_DOMAINS][logic [15:0]];
int dfill_senders_done;
bit dfill_reset_done;

// Target frame whose end places the reset
int dfill_target_port;
logic [3:0] dfill_target_type;
logic [15:0] dfill_target_seq;
int dfill_target_bytes;
bit dfill_target_early;
bit dfill_target_fired;
longint dfill_target_eof;
event dfill_target_end;

// Pdelay_Req records of every port, and the answers checked
dfill_frame_t dfill_requests[NP][logic [15:0]];
atw_fine_t dfill_resp_t3[NP][logic [15:0]];
int dfill_resp_checked[NP];
int dfill_rfu_checked[NP];
int dfill_nodesc_answered;

// Frame is hit by a reset window of its port: no descriptor
function automatic bit dfill_no_desc(int p, longint sof, longint eof);
  foreach (dfill_port_windows[w]) begin
    if (dfill_port_windows[w].target != p) continue;
    if (dfill_port_windows[w].first <= eof + 2 && dfill_port_windows[w].last >= sof) return 1;
  end
  return 0;
endfunction

function automatic int dfill_class_of(logic [3:0] msg_type);
  case (msg_type)
    `ATW_MSG_PDELAY_REQ, `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU: return `ATW_CLASS_PDELAY;
    `ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP: return `ATW_CLASS_SYNC;
    `ATW_MSG_ANNOUNCE, `ATW_MSG_SIGNALING: return `ATW_CLASS_ANNOUNCE;
    default: return -1;
  endcase
endfunction

// Poison the pair of a Sync-class frame that makes no descriptor on the slave port
function automatic void dfill_poison(dfill_frame_t f);
  if (f.port != 0 || f.class_index != `ATW_CLASS_SYNC) return;
  if (f.has_origin) inst[0].poisoned.push_back(f.origin);
  else if (dfill_origin_of[f.domain].exists(f.seq)) inst[0].poisoned.push_back(dfill_origin_of[f.domain][f.seq]);
endfunction

// Record every frame of PHY RX, with its sof and eof cycles
task automatic dfill_rx_monitor(int p);
  atw_bytes_t bytes;
  longint sof;
  int phase;
  logic [15:0] data;
  bit target;
  forever begin
    @(negedge clk[0]);
    #1;
    if (inst[0].vif.phy_rx_valid[p] !== 1'b1) continue;
    data = inst[0].vif.phy_rx_data[16*p+:16];
    if (inst[0].vif.phy_rx_sof[p]) begin
      bytes.delete();
      dfill_in_frame[p] = 1;
      dfill_sofs++;
      sof = inst[0].cycle;
      phase = inst[0].vif.phy_rx_phase[4*p+:4];
      target = 0;
    end
    if (!dfill_in_frame[p]) continue;
    bytes.push_back(data[15:8]);
    if (!(inst[0].vif.phy_rx_eof[p] && inst[0].vif.phy_rx_odd[p])) bytes.push_back(data[7:0]);

    // Spot the target by messageType and sequenceId, and fire an early reset before its last beat
    if (!target && !dfill_target_fired && p == dfill_target_port && bytes.size() >= 46 &&
        bytes[14][3:0] == dfill_target_type && {bytes[44], bytes[45]} == dfill_target_seq) begin
      target = 1;
    end
    if (target && dfill_target_early && !dfill_target_fired && !inst[0].vif.phy_rx_eof[p] &&
        bytes.size() + 2 >= dfill_target_bytes) begin
      dfill_target_fired = 1;
      dfill_target_eof = -1;
      ->dfill_target_end;
    end
    if (!inst[0].vif.phy_rx_eof[p]) continue;

    // Close the frame
    dfill_in_frame[p] = 0;
    dfill_rx_frames[p]++;
    dfill_last_eof = inst[0].cycle;
    if (target && !dfill_target_fired) begin
      dfill_target_fired = 1;
      dfill_target_eof = inst[0].cycle;
      ->dfill_target_end;
    end else if (target) begin
      dfill_target_eof = inst[0].cycle;
    end
    if (!inst[0].vif.phy_rx_err[p] && atw_fcs_ok(bytes)) dfill_rx_frame(p, bytes, sof, inst[0].cycle, phase);
  end
endtask

function automatic void dfill_rx_frame(int p, atw_bytes_t bytes, longint sof, longint eof, int phase);
  atw_parsed_t parsed;
  dfill_frame_t f;
  parsed = atw_parse(bytes);
  if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2) return;
  f.class_index = dfill_class_of(parsed.msg.msg_type);
  if (f.class_index < 0) return;
  f.port = p;
  f.msg_type = parsed.msg.msg_type;
  f.seq = parsed.msg.seq;
  f.domain = (f.class_index == `ATW_CLASS_PDELAY) ? 0 : int'(parsed.msg.domain_num);
  f.sof = sof;
  f.eof = eof;
  f.src = parsed.msg.src_id;
  f.t2 = inst[0].local_valid ? inst[0].ingress_ts(p, sof, phase) : 0;
  f.has_origin = (f.msg_type == `ATW_MSG_FOLLOW_UP) ||
                 (f.msg_type == `ATW_MSG_SYNC && !parsed.msg.flags[`ATW_FLAG_TWO_STEP]);
  f.origin = atw_wts_to_fine(parsed.msg.origin);
  if (f.domain >= DFILL_DOMAINS) return;
  if (f.class_index != `ATW_CLASS_PDELAY) dfill_last_long_eof = eof;
  dfill_frames.push_back(f);
  dfill_recent[p].push_back(f);
  while (dfill_recent[p].size() > 4) void'(dfill_recent[p].pop_front());
  if (f.msg_type == `ATW_MSG_PDELAY_REQ) dfill_requests[p][f.seq] = f;
  if (dfill_no_desc(p, sof, eof)) dfill_poison(f);
endfunction

// Hold every Pdelay_Resp and Pdelay_Resp_Follow_Up to the request it answers
task automatic dfill_resp_monitor(int p);
  atw_bytes_t frame;
  longint cycle;
  int phase;
  real edge_ns;
  real depart_ns;
  atw_fine_t tod[ND];
  atw_parsed_t parsed;
  bit err;
  forever begin
    review_next_tx(p, frame, cycle, phase, edge_ns, depart_ns, tod, err);
    if (err || !atw_fcs_ok(frame)) continue;
    parsed = atw_parse(frame);
    if (!parsed.is_ptp || !inst[0].local_valid) continue;
    dfill_check_resp(p, parsed.msg, inst[0].egress_ts(p, cycle, phase));
  end
endtask

function automatic void dfill_check_resp(int p, atw_msg_t msg, atw_fine_t egress);
  atw_fine_t sent;
  atw_ivl_t diff;
  logic [15:0] seq;
  dfill_frame_t request;
  seq = msg.seq;
  sent = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(msg.corr);
  case (msg.msg_type)
    `ATW_MSG_PDELAY_RESP: begin
      if (!dfill_requests[p].exists(seq)) begin
        inst[0].error($sformatf("port %0d Pdelay_Resp seq %0d answers no Pdelay_Req seen on the port, or answers one twice",
                                p, seq));
        return;
      end
      request = dfill_requests[p][seq];
      dfill_requests[p].delete(seq);
      if (dfill_no_desc(p, request.sof, request.eof)) begin
        dfill_nodesc_answered++;
        inst[0].error($sformatf("port %0d Pdelay_Resp seq %0d answers a Pdelay_Req that met a port reset (sof %0d, eof %0d)",
                                p, seq, request.sof, request.eof));
      end
      if (msg.req_id != request.src) begin
        inst[0].error($sformatf("port %0d Pdelay_Resp seq %0d requestingPortIdentity %h, request from %h", p, seq,
                                msg.req_id, request.src));
      end
      diff = atw_fine_to_ivl(sent - request.t2);
      if (diff < -TOLERANCE_LSB || diff > TOLERANCE_LSB) begin
        inst[0].error($sformatf("port %0d Pdelay_Resp seq %0d t2 %0.5f ns, ingress of that request %0.5f ns", p, seq,
                                fine_to_ns(sent % ATW_FINE_PER_SEC), fine_to_ns(request.t2 % ATW_FINE_PER_SEC)));
      end
      dfill_resp_t3[p][seq] = egress;
      dfill_resp_checked[p]++;
    end
    `ATW_MSG_PDELAY_RFU: begin
      if (!dfill_resp_t3[p].exists(seq)) begin
        inst[0].error($sformatf("port %0d Pdelay_Resp_Follow_Up seq %0d without its Pdelay_Resp", p, seq));
        return;
      end
      diff = atw_fine_to_ivl(sent - dfill_resp_t3[p][seq]);
      if (diff < -TOLERANCE_LSB || diff > TOLERANCE_LSB) begin
        inst[0].error($sformatf("port %0d Pdelay_Resp_Follow_Up seq %0d t3 %0.5f ns, its Pdelay_Resp left at %0.5f ns",
                                p, seq, fine_to_ns(sent % ATW_FINE_PER_SEC),
                                fine_to_ns(dfill_resp_t3[p][seq] % ATW_FINE_PER_SEC)));
      end
      dfill_resp_t3[p].delete(seq);
      dfill_rfu_checked[p]++;
    end
    default: ;
  endcase
endfunction

// Attach a responding neighbour to every port above 1
task automatic dfill_attach_neighbours(real mean_ns);
  for (int p = 2; p < NP; p++) begin
    atw_link side;
    atw_node node;
    side = new($sformatf("side%0d", p));
    side.set_delay(mean_ns, 0.0);
    side.down.to_model = 1;
    node = new($sformatf("neighbour%0d", p), 64'h00_1B_19_FF_FE_00_0E_00 | 64'(p));
    node.rx_wire = side.down;
    node.tx_wire = side.up;
    node.link_mean_ns = mean_ns;
    inst[0].tx_wire[p] = side.down;
    inst[0].rx_wire[p] = side.up;
    inst[0].link_up[p] = 1;
    inst[0].master_port[p] = 1;
    node.run();
    dfill_sender[p] = node;
  end
endtask

// Send one item on PHY RX of port p; target marks the frame that places the reset
task automatic dfill_send(int p, int kind, int domain, bit target, bit target_follow_up);
  atw_node node;
  atw_msg_t msg;
  atw_msg_t follow_up;
  atw_fine_t origin;
  logic [79:0] wts;
  atw_bytes_t frame;
  real depart;
  node = dfill_sender[p];
  dfill_seq[p]++;
  case (kind)
    DFILL_REQ: begin
      msg = node.new_msg(`ATW_MSG_PDELAY_REQ);
      msg.seq = dfill_seq[p];
    end
    DFILL_PAIR, DFILL_ONE_STEP: begin
      // Number the slave port's Syncs in one sequence per domain, so the relay model pairs them
      msg = node.new_msg(`ATW_MSG_SYNC);
      msg.domain_num = 8'(domain);
      msg.log_int = gm.log_sync;
      if (p == 0) begin
        dfill_sync_seq[domain]++;
        msg.seq = dfill_sync_seq[domain];
      end else begin
        msg.seq = dfill_seq[p];
      end
      if (kind == DFILL_ONE_STEP) begin
        msg.flags[`ATW_FLAG_TWO_STEP] = 1'b0;
        msg.fu_tlv = 1;
        msg.csro = 32'(domain * 1000 + 77);
      end
    end
    DFILL_ANNOUNCE: begin
      msg = node.new_msg(`ATW_MSG_ANNOUNCE);
      msg.domain_num = 8'(domain);
      msg.seq = dfill_seq[p];
      msg.log_int = gm.log_announce;
      msg.flags[3] = 1'b1;
      msg.utc_offset = 16'd37;
      msg.prio1 = gm.prio1;
      msg.quality = gm.quality;
      msg.prio2 = gm.prio2;
      msg.gm_id = gm.clock_id;
      msg.steps = 16'd1;
      msg.time_source = 8'h20;
      msg.trace_len = 2;
      msg.trace[0] = gm.clock_id;
      msg.trace[1] = node.clock_id;
    end
    default: begin
      msg = node.new_msg(`ATW_MSG_SIGNALING);
      msg.domain_num = 8'(domain);
      msg.seq = dfill_seq[p];
    end
  endcase

  // Take a one-step origin when the wire is free, then send
  if (kind == DFILL_ONE_STEP) begin
    wait_until_ns(node.tx_wire.free_ns - node.tx_wire.delay_ns);
    origin = node.osc.local_fine(now_ns());
    wts = atw_fine_to_wts(origin);
    msg.origin = wts;
    msg.corr = atw_fine_to_ivl(origin - atw_wts_to_fine(wts));
    if (p == 0) dfill_origin_of[domain][msg.seq] = atw_wts_to_fine(wts);
  end
  frame = node.frame_of(msg);
  if (target && !target_follow_up) dfill_arm(p, msg.msg_type, msg.seq, frame.size());
  node.send_raw(frame, 0, 0.0, depart);
  if (kind != DFILL_PAIR) return;

  // Follow a two-step Sync at once with its Follow_Up
  origin = node.osc.local_fine(depart);
  wts = atw_fine_to_wts(origin);
  follow_up = node.new_msg(`ATW_MSG_FOLLOW_UP);
  follow_up.domain_num = 8'(domain);
  follow_up.seq = msg.seq;
  follow_up.log_int = gm.log_sync;
  follow_up.origin = wts;
  follow_up.corr = atw_fine_to_ivl(origin - atw_wts_to_fine(wts)) + atw_ivl_t'(1000 * (domain + 1));
  follow_up.csro = 32'(domain * 1000 + 55);
  follow_up.gm_tbi = 16'(domain + 3);
  if (p == 0) dfill_origin_of[domain][msg.seq] = atw_wts_to_fine(wts);
  frame = node.frame_of(follow_up);
  if (target && target_follow_up) dfill_arm(p, follow_up.msg_type, follow_up.seq, frame.size());
  node.send_raw(frame, 0, 0.0, depart);
endtask

function automatic void dfill_arm(int p, logic [3:0] msg_type, logic [15:0] seq, int bytes);
  dfill_target_port = p;
  dfill_target_type = msg_type;
  dfill_target_seq = seq;
  dfill_target_bytes = bytes;
endfunction

// Every port cycles through every kind in both domains; one item of the target port is the target
task automatic dfill_port_flood(int p, int items, int target_item, bit target_follow_up);
  int kinds[5] = '{DFILL_REQ, DFILL_PAIR, DFILL_ANNOUNCE, DFILL_ONE_STEP, DFILL_SIGNALING};
  for (int n = 0; n < items; n++) begin
    dfill_send(p, kinds[(n+p)%5], ((n / 5) + p) % DFILL_DOMAINS, n == target_item, target_follow_up);
  end
  dfill_senders_done++;
endtask

// Index of the first item at or after 4 whose kind makes the class on port p
function automatic int dfill_target_item(int p, int class_index);
  int kinds[5] = '{DFILL_REQ, DFILL_PAIR, DFILL_ANNOUNCE, DFILL_ONE_STEP, DFILL_SIGNALING};
  for (int n = 4; n < 40; n++) begin
    case (class_index)
      `ATW_CLASS_PDELAY: if (kinds[(n+p)%5] == DFILL_REQ) return n;
      `ATW_CLASS_SYNC: if (kinds[(n+p)%5] == DFILL_PAIR) return n;
      default: if (kinds[(n+p)%5] == DFILL_ANNOUNCE || kinds[(n+p)%5] == DFILL_SIGNALING) return n;
    endcase
  end
  return 4;
endfunction

// Apply the reset of one event at the chosen offset from the target's end
task automatic dfill_reset(bit port_kind, int target, int offset, int hold);
  dfill_window_t window;
  longint start;
  dfill_reset_done = 0;
  @(dfill_target_end);
  if (dfill_target_eof >= 0) begin
    for (int k = 0; k < offset; k++) begin
      @(negedge clk[0]);
      #1;
    end
  end
  window.target = target;
  if (port_kind) begin
    // Drive link down directly, so the low level is sampled with the beat of this cycle. The
    // port takes port_rst through its own register, so its reset is one cycle later still.
    start = inst[0].cycle;
    inst[0].link_up[target] = 0;
    inst[0].vif.port_link_up[target] = 1'b0;
    window.first = start + 2;
    window.last = start + hold + 1;
    dfill_port_windows.push_back(window);
    foreach (dfill_recent[target][i]) begin
      if (dfill_no_desc(target, dfill_recent[target][i].sof, dfill_recent[target][i].eof)) dfill_poison(dfill_recent[target][i]);
    end
    for (int k = 0; k < hold; k++) begin
      @(negedge clk[0]);
      #1;
    end
    inst[0].link_up[target] = 1;
    inst[0].vif.port_link_up[target] = 1'b1;
  end else begin
    // The domain reset rises one cycle after the register write, inside the access
    start = inst[0].cycle;
    window.first = start;
    window.last = start + 64;
    dfill_dom_windows.push_back(window);
    apb_write(0, DOM_RESET, 32'(1 << target));
    repeat (hold) apb_write(0, SCRATCH, 32'(hold));
    apb_write(0, DOM_RESET, 32'h0);
    dfill_dom_windows[$].last = inst[0].cycle + 2;
  end
  dfill_reset_done = 1;
  wait (dfill_target_eof >= 0);
  $display("desc_fill: %s %0d in reset from cycle %0d to %0d, the target frame ended in cycle %0d",
           port_kind ? "port" : "domain", target, window.first, port_kind ? window.last : dfill_dom_windows[$].last,
           dfill_target_eof);
endtask

// Read every descriptor counter once no descriptor can still wait. The
// neighbours keep answering the peer delay requests, so only the pdelay
// window is asked of their frames.
task automatic dfill_snapshot(output dfill_counts_t counts);
  logic [31:0] value;
  longint quiet;
  longint quiet_pdelay;
  int sofs;
  quiet = atw_class_inflight_window(`ATW_CLASS_SYNC, NP, `ATW_CLASS_FIFO_DEPTH) + 8;
  quiet_pdelay = atw_class_inflight_window(`ATW_CLASS_PDELAY, NP, `ATW_CLASS_FIFO_DEPTH) + 8;
  for (int attempt = 0; attempt < 200; attempt++) begin
    bit busy;
    busy = 1;
    while (busy) begin
      wait_cycles(0, 1);
      busy = inst[0].cycle - dfill_last_long_eof < quiet || inst[0].cycle - dfill_last_eof < quiet_pdelay;
      for (int p = 0; p < NP; p++) if (dfill_in_frame[p]) busy = 1;
    end
    sofs = dfill_sofs;
    for (int p = 0; p < NP; p++) begin
      apb_read(0, PORT_RX(p, RX_FRAMES), value);
      counts.frames[p] = value;
      apb_read(0, PORT_RX(p, RX_GOOD), value);
      counts.good[p] = value;
      for (int c = 0; c < DFILL_CLASSES; c++) begin
        apb_read(0, PORT_RX(p, RX_DROP_PDELAY + 4 * c), value);
        counts.drop[p*DFILL_CLASSES+c] = value;
      end
      apb_read(0, PORT_RX(p, RX_DROP_EPOCH), value);
      counts.epoch[p] = value;
      counts.pd_taken[p] = 0;
      apb_read(0, PD_PORT(p, 'h24), value);
      counts.pd_taken[p] += value;
      apb_read(0, PD_PORT(p, 'h14), value);
      counts.pd_taken[p] += value;
      apb_read(0, PD_PORT(p, 'h18), value);
      counts.pd_taken[p] += value;
    end
    for (int d = 0; d < DFILL_DOMAINS; d++) begin
      apb_read(0, SYNC_RX_SYNC(d), value);
      counts.sync_taken[d] = value;
      apb_read(0, SYNC_RX_FU(d), value);
      counts.sync_taken[d] += value;
      apb_read(0, BMCA_REG(d, 'h60), value);
      counts.announce_taken[d] = value;
      apb_read(0, BMCA_REG(d, 'h78), value);
      counts.announce_taken[d] += value;
    end
    if (dfill_sofs == sofs) return;
  end
  inst[0].error("no quiet time on PHY RX for a counter snapshot");
endtask

// Descriptors of a frame list that one window can remove without a count
function automatic int dfill_window_loss(dfill_window_t window, bit port_kind, int class_index, int domain);
  longint reach;
  int count;
  int cap;
  reach = atw_class_inflight_window(class_index, NP, `ATW_CLASS_FIFO_DEPTH);
  count = 0;
  foreach (dfill_frames[i]) begin
    dfill_frame_t f;
    f = dfill_frames[i];
    if (f.class_index != class_index || f.domain != domain) continue;
    if (dfill_no_desc(f.port, f.sof, f.eof)) continue;
    if (port_kind) begin
      if (f.port == window.target && f.eof + 2 < window.first && f.eof + 2 + reach >= window.first) count++;
    end else begin
      if (class_index != `ATW_CLASS_PDELAY && f.domain == window.target && f.sof <= window.last &&
          f.eof + 2 + reach >= window.first) begin
        count++;
      end
    end
  end
  cap = atw_reset_loss_cap(`ATW_CLASS_FIFO_DEPTH, port_kind ? 1 : NP);
  return (count < cap) ? count : cap;
endfunction

// Balance every class of one event against the frames seen and the resets applied
task automatic dfill_check(string name, dfill_counts_t earlier, dfill_counts_t later, bit port_kind);
  string class_names[DFILL_CLASSES] = '{"pdelay", "sync", "announce"};
  longint made[NP][DFILL_CLASSES];
  longint made_dom[DFILL_CLASSES][DFILL_DOMAINS];
  longint push[NP][DFILL_CLASSES][$];
  int lost_port[NP][DFILL_CLASSES];
  int lost_dom[DFILL_CLASSES][DFILL_DOMAINS];
  longint taken;
  longint dropped;
  longint epoch[NP];
  longint epoch_all;
  longint made_total;
  longint counted_total;
  int nodesc;
  nodesc = 0;
  made_total = 0;
  counted_total = 0;
  for (int p = 0; p < NP; p++) begin
    for (int c = 0; c < DFILL_CLASSES; c++) begin
      made[p][c] = 0;
      lost_port[p][c] = 0;
    end
  end
  for (int c = 0; c < DFILL_CLASSES; c++) begin
    for (int d = 0; d < DFILL_DOMAINS; d++) begin
      made_dom[c][d] = 0;
      lost_dom[c][d] = 0;
    end
  end

  // Sort the frames of the event
  foreach (dfill_frames[i]) begin
    dfill_frame_t f;
    f = dfill_frames[i];
    if (dfill_no_desc(f.port, f.sof, f.eof)) begin
      nodesc++;
      continue;
    end
    made[f.port][f.class_index]++;
    made_dom[f.class_index][f.domain]++;
    push[f.port][f.class_index].push_back(f.eof + 2);
  end
  foreach (dfill_port_windows[w]) begin
    for (int c = 0; c < DFILL_CLASSES; c++) begin
      for (int d = 0; d < DFILL_DOMAINS; d++) begin
        int n;
        n = dfill_window_loss(dfill_port_windows[w], 1, c, d);
        lost_port[dfill_port_windows[w].target][c] += n;
        lost_dom[c][d] += n;
      end
    end
  end
  foreach (dfill_dom_windows[w]) begin
    for (int c = `ATW_CLASS_SYNC; c < DFILL_CLASSES; c++) begin
      lost_dom[c][dfill_dom_windows[w].target] += dfill_window_loss(dfill_dom_windows[w], 0, c,
                                                                    dfill_dom_windows[w].target);
    end
  end

  // Check the frame counters of every port exactly
  for (int p = 0; p < NP; p++) begin
    longint good;
    good = 0;
    for (int c = 0; c < DFILL_CLASSES; c++) good += made[p][c];
    if (later.frames[p] - earlier.frames[p] != dfill_rx_frames[p]) begin
      inst[0].error($sformatf("%s: port %0d RX_FRAMES +%0d, %0d frames on PHY RX", name, p,
                              later.frames[p] - earlier.frames[p], dfill_rx_frames[p]));
    end
    if (later.good[p] - earlier.good[p] != good) begin
      inst[0].error($sformatf("%s: port %0d RX_GOOD +%0d, %0d frames clear of a port reset", name, p,
                              later.good[p] - earlier.good[p], good));
    end
  end

  // Check the reads cut by a port reset, at most the one in progress per reset of the port
  epoch_all = 0;
  for (int p = 0; p < NP; p++) begin
    int resets;
    resets = 0;
    foreach (dfill_port_windows[w]) if (dfill_port_windows[w].target == p) resets++;
    epoch[p] = later.epoch[p] - earlier.epoch[p];
    epoch_all += epoch[p];
    if (epoch[p] > resets) begin
      inst[0].error($sformatf("%s: port %0d RX_DROP_EPOCH +%0d with %0d port resets", name, p, epoch[p], resets));
    end
  end

  // Check the pdelay class port by port
  for (int p = 0; p < NP; p++) begin
    longint low;
    int allowed;
    taken = later.pd_taken[p] - earlier.pd_taken[p];
    dropped = later.drop[p*DFILL_CLASSES+`ATW_CLASS_PDELAY] - earlier.drop[p*DFILL_CLASSES+`ATW_CLASS_PDELAY];
    low = made[p][`ATW_CLASS_PDELAY] - lost_port[p][`ATW_CLASS_PDELAY];
    allowed = atw_class_drop_bound(push[p][`ATW_CLASS_PDELAY], `ATW_CLASS_FIFO_DEPTH,
                                   atw_class_pop_bound(`ATW_CLASS_PDELAY, NP));
    if (taken + dropped > made[p][`ATW_CLASS_PDELAY] || taken + dropped < low) begin
      inst[0].error($sformatf("%s: port %0d pdelay taken %0d + dropped %0d, %0d descriptors made of which %0d may be lost to the reset",
                              name, p, taken, dropped, made[p][`ATW_CLASS_PDELAY], lost_port[p][`ATW_CLASS_PDELAY]));
    end
    if (dropped > allowed) begin
      inst[0].error($sformatf("%s: port %0d RX_DROP_PDELAY +%0d, the service bound allows %0d", name, p, dropped,
                              allowed));
    end
  end

  // Check the sync and announce classes over all ports, their engines count per domain
  for (int c = `ATW_CLASS_SYNC; c < DFILL_CLASSES; c++) begin
    longint made_all;
    longint lost_all;
    longint taken_all;
    made_all = 0;
    lost_all = 0;
    taken_all = 0;
    dropped = 0;
    for (int p = 0; p < NP; p++) begin
      longint port_drops;
      int allowed;
      port_drops = later.drop[p*DFILL_CLASSES+c] - earlier.drop[p*DFILL_CLASSES+c];
      dropped += port_drops;
      allowed = (c == `ATW_CLASS_SYNC) ?
          atw_class_drop_bound(push[p][c], `ATW_CLASS_FIFO_DEPTH, atw_class_pop_bound(c, NP)) : 0;
      if (port_drops > allowed) begin
        inst[0].error($sformatf("%s: port %0d RX_DROP of the %s class +%0d, the service bound allows %0d", name, p,
                                class_names[c], port_drops, allowed));
      end
    end
    for (int d = 0; d < DFILL_DOMAINS; d++) begin
      taken = (c == `ATW_CLASS_SYNC) ? later.sync_taken[d] - earlier.sync_taken[d] :
          later.announce_taken[d] - earlier.announce_taken[d];
      made_all += made_dom[c][d];
      lost_all += lost_dom[c][d];
      taken_all += taken;
      if (taken > made_dom[c][d] || taken < made_dom[c][d] - lost_dom[c][d] - dropped) begin
        inst[0].error($sformatf("%s: %s class of domain %0d taken %0d, %0d descriptors made, %0d may be lost, %0d dropped",
                                name, class_names[c], d, taken, made_dom[c][d], lost_dom[c][d], dropped));
      end
    end
    if (taken_all + dropped > made_all || taken_all + dropped < made_all - lost_all) begin
      inst[0].error($sformatf("%s: %s class taken %0d + dropped %0d, %0d descriptors made of which %0d may be lost",
                              name, class_names[c], taken_all, dropped, made_all, lost_all));
    end
    made_total += made_all;
    counted_total += taken_all + dropped;
    $display("desc_fill: %s, %s class, made %0d, taken %0d, dropped %0d, may be lost %0d", name, class_names[c],
             made_all, taken_all, dropped, lost_all);
  end
  begin
    longint pd_made;
    longint pd_taken;
    longint pd_lost;
    pd_made = 0;
    pd_taken = 0;
    pd_lost = 0;
    for (int p = 0; p < NP; p++) begin
      pd_made += made[p][`ATW_CLASS_PDELAY];
      pd_taken += later.pd_taken[p] - earlier.pd_taken[p];
      pd_lost += lost_port[p][`ATW_CLASS_PDELAY];
      counted_total += later.drop[p*DFILL_CLASSES+`ATW_CLASS_PDELAY] -
                       earlier.drop[p*DFILL_CLASSES+`ATW_CLASS_PDELAY];
    end
    made_total += pd_made;
    counted_total += pd_taken;
    $display("desc_fill: %s, pdelay class, made %0d, taken %0d, may be lost %0d, %0d frames without a descriptor",
             name, pd_made, pd_taken, pd_lost, nodesc);
  end

  // A descriptor is taken, dropped for a full class or dropped in its read, never two of these
  if (counted_total + epoch_all > made_total) begin
    inst[0].error($sformatf("%s: %0d descriptors taken or dropped and %0d dropped in their read, %0d made", name,
                            counted_total, epoch_all, made_total));
  end
  $display("desc_fill: %s, %0d descriptors made, %0d taken or dropped, %0d dropped in their read by a port reset",
           name, made_total, counted_total, epoch_all);
endtask

// One event: a flood on every port, one reset placed after the target's end, then the balance
task automatic dfill_event(int index, bit port_kind, int target, int class_index, int offset, int hold,
                           ref dfill_counts_t counts);
  dfill_counts_t earlier;
  int target_port;
  int item;
  bit follow_up;
  string name;
  earlier = counts;
  dfill_frames.delete();
  dfill_port_windows.delete();
  dfill_dom_windows.delete();
  for (int p = 0; p < NP; p++) begin
    dfill_rx_frames[p] = 0;
    dfill_recent[p].delete();
  end
  target_port = port_kind ? target : index % NP;
  item = dfill_target_item(target_port, class_index);
  follow_up = (class_index == `ATW_CLASS_SYNC) && (index % 2 == 1);
  dfill_target_early = (offset < 0);
  dfill_target_fired = 0;
  dfill_target_eof = -1;
  dfill_target_port = -1;
  name = $sformatf("event %0d", index);
  $display("desc_fill: %s, %s reset of %0d after a %s%s frame of port %0d, offset %0d, held %0d", name,
           port_kind ? "port" : "domain", target, (class_index == `ATW_CLASS_PDELAY) ? "pdelay" :
           (class_index == `ATW_CLASS_SYNC) ? "sync" : "announce", follow_up ? " (Follow_Up)" : "",
           target_port, offset, hold);

  // Flood every port at once and place the reset
  dfill_senders_done = 0;
  dfill_reset_done = 0;
  fork
    dfill_reset(port_kind, target, (offset < 0) ? 0 : offset, hold);
  join_none
  for (int p = 0; p < NP; p++) begin
    automatic int port = p;
    fork
      dfill_port_flood(port, DFILL_ITEMS, (port == target_port) ? item : -1, follow_up);
    join_none
  end
  wait (dfill_senders_done == NP);
  wait (dfill_reset_done);
  wait_cycles(0, 80);
  if (!dfill_target_fired) inst[0].error($sformatf("%s: the target frame was not seen on PHY RX", name));
  dfill_snapshot(counts);
  dfill_check(name, earlier, counts, port_kind);
endtask

task automatic test_desc_fill();
  localparam int OFFSETS = 42;
  dfill_counts_t counts;
  logic [31:0] role;
  logic [31:0] status;
  int events;
  int relay_before;
  start_watchdog(4_000_000);
  hops = 1;
  build_line(1, 100.0);
  dfill_sender[0] = gm;
  dfill_sender[1] = partner;
  dfill_attach_neighbours(100.0);
  partner.initiate_pdelay = 0;
  dfill_last_eof = 0;
  dfill_last_long_eof = 0;
  dfill_sofs = 0;
  dfill_nodesc_answered = 0;
  for (int p = 0; p < NP; p++) begin
    dfill_seq[p] = 16'd9000 + 16'(p * 4000);
    dfill_resp_checked[p] = 0;
    dfill_rfu_checked[p] = 0;
    dfill_in_frame[p] = 0;
  end
  for (int d = 0; d < DFILL_DOMAINS; d++) dfill_sync_seq[d] = 16'd2000 + 16'(d * 20000);
  $display("desc_fill: %0d ports, %0d domains in use, class FIFO depth %0d, in-flight windows %0d, %0d and %0d cycles",
           NP, DFILL_DOMAINS, `ATW_CLASS_FIFO_DEPTH,
           atw_class_inflight_window(`ATW_CLASS_PDELAY, NP, `ATW_CLASS_FIFO_DEPTH),
           atw_class_inflight_window(`ATW_CLASS_SYNC, NP, `ATW_CLASS_FIFO_DEPTH),
           atw_class_inflight_window(`ATW_CLASS_ANNOUNCE, NP, `ATW_CLASS_FIFO_DEPTH));
  if (ND < 2) inst[0].error("desc_fill needs two domains, the build has one");

  // Configure port 0 slave and every other port master in both domains
  power_up(1);
  configure(0);
  role = ROLE_SLAVE;
  for (int p = 1; p < NP; p++) role |= ROLE_MASTER << (2 * p);
  for (int p = 2; p < NP; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)});
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  for (int d = 0; d < DFILL_DOMAINS; d++) begin
    apb_write(0, SYNC_INTERVAL(d), SYNC_CYCLES);
    apb_write(0, SYNC_LOG_INTERVAL(d), 32'(8'(LOG_SYNC)));
    apb_write(0, SYNC_RECEIPT_TIMEOUT(d), 3 * SYNC_CYCLES);
    apb_write(0, ANN_INTERVAL(d), ANNOUNCE_CYCLES);
    apb_write(0, ANN_RECEIPT_TIMEOUT(d), 3 * ANNOUNCE_CYCLES);
    apb_write(0, PORT_ROLE(d), role);
    apb_write(0, DOM_CFG(d), dom_cfg_value(1, d));
  end
  apb_write(0, PD_TIMEOUT, 3000);
  apb_write(0, PD_INTERVAL, 6000);
  gm.run();
  partner.run();
  for (int p = 0; p < NP; p++) begin
    automatic int port = p;
    fork
      dfill_rx_monitor(port);
      dfill_resp_monitor(port);
    join_none
  end

  // Settle peer delay and the relay, then keep only the floods on the slave port
  wait_ns(600_000.0);
  for (int p = 0; p < NP; p++) begin
    apb_read(0, PD_STATUS(p), status);
    if (!status[0]) inst[0].error($sformatf("port %0d not asCapable before the floods", p));
  end
  gm.enabled = 0;
  wait_ns(20_000.0);
  dfill_snapshot(counts);
  relay_before = inst[0].relay_checked;
  $display("desc_fill: settled, %0d Follow_Ups relayed", relay_before);

  // Sweep the reset over the cycles around the end of a frame, a port reset and a domain reset per offset
  events = 0;
  for (int offset = -1; offset < OFFSETS - 1; offset++) begin
    dfill_event(events, 1, (events / 2) % NP, (events / 2) % DFILL_CLASSES, offset, 1 + events % 3, counts);
    events++;
    dfill_event(events, 0, (events / 2) % DFILL_DOMAINS, (events / 2) % DFILL_CLASSES, offset, events % 3,
                counts);
    events++;
  end

  // Report what the floods exercised
  for (int p = 0; p < NP; p++) begin
    $display("desc_fill: port %0d, %0d Pdelay_Resp and %0d Pdelay_Resp_Follow_Up checked against their requests", p,
             dfill_resp_checked[p], dfill_rfu_checked[p]);
    if (dfill_resp_checked[p] < 10) inst[0].error($sformatf("port %0d answered only %0d flood requests", p, dfill_resp_checked[p]));
  end
  $display("desc_fill: %0d events, %0d relayed Follow_Ups checked during the floods, %0d failed", events,
           inst[0].relay_checked - relay_before, inst[0].relay_failed);
  if (inst[0].relay_checked - relay_before < 20) inst[0].error("fewer than 20 relayed Follow_Ups checked during the floods");
  finish(1);
endtask
