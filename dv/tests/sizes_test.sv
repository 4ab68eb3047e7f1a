// Eight-port pathTrace relay and class FIFO brim

// ------------------------------------------------------------------
// Shared state

logic [63:0] sizes_trace_current[$];
logic [63:0] sizes_trace_previous[$];
int sizes_trace_round;
int sizes_trace_matched[NP];
int sizes_trace_total[NP];
int sizes_trace_wrong;
bit sizes_announce_stop;

// ------------------------------------------------------------------
// trace_large

// Decode every Announce of one master port and compare its pathTrace
task automatic sizes_trace_monitor(int p);
  atw_bytes_t frame;
  longint cycle;
  int phase;
  real edge_ns;
  real depart_ns;
  atw_fine_t tod[ND];
  atw_parsed_t parsed;
  logic [63:0] expected[$];
  bit err;
  forever begin
    review_next_tx(p, frame, cycle, phase, edge_ns, depart_ns, tod, err);
    if (err || !atw_fcs_ok(frame)) continue;
    parsed = atw_parse(frame);
    if (!parsed.is_ptp || parsed.msg.msg_type != `ATW_MSG_ANNOUNCE) continue;
    sizes_trace_total[p]++;

    // Accept the trace of this round or, for a request queued before the change, the last one
    if (atw_relayed_trace(sizes_trace_current, 1, inst[0].clock_id, expected) &&
        sizes_trace_same(parsed.msg, expected)) begin
      sizes_trace_matched[p]++;
      continue;
    end
    if (atw_relayed_trace(sizes_trace_previous, 1, inst[0].clock_id, expected) &&
        sizes_trace_same(parsed.msg, expected)) begin
      continue;
    end
    sizes_trace_wrong++;
    $display("ERROR: port %0d round %0d Announce seq %0d pathTrace %0s of %0d entries, expected %0d",
             p, sizes_trace_round, parsed.msg.seq, parsed.msg.trace_tlv ? "TLV" : "no TLV",
             parsed.msg.trace_len, sizes_trace_current.size() + 1);
    for (int k = 0; k < parsed.msg.trace_len; k++) begin
      if (k < expected.size() && parsed.msg.trace[k] != expected[k]) begin
        $display("ERROR: port %0d first wrong entry %0d is %h", p, k, parsed.msg.trace[k]);
        break;
      end
    end
  end
endtask

function automatic bit sizes_trace_same(atw_msg_t msg, logic [63:0] expected[$]);
  if (!msg.trace_tlv || msg.trace_len != expected.size()) return 0;
  for (int k = 0; k < msg.trace_len; k++) if (msg.trace[k] != expected[k]) return 0;
  return 1;
endfunction

// Keep the slave port receiving Announces with the trace of the round
task automatic sizes_announce_sender(real gap_ns);
  real depart;
  while (!sizes_announce_stop) begin
    gm.send_raw(announce_trace_frame(sizes_trace_current), 0, 0.0, depart);
    wait_ns(gap_ns);
  end
endtask

// Attach a responding neighbour to every port above 1
task automatic sizes_attach_neighbours(real mean_ns);
  atw_link links[];
  atw_node nodes[];
  links = new[NP];
  nodes = new[NP];
  for (int p = 2; p < NP; p++) begin
    links[p] = new($sformatf("side%0d", p));
    links[p].set_delay(mean_ns, 0.0);
    links[p].down.to_model = 1;
    nodes[p] = new($sformatf("neighbour%0d", p), 64'h00_1B_19_FF_FE_00_0C_00 | 64'(p));
    nodes[p].rx_wire = links[p].down;
    nodes[p].tx_wire = links[p].up;
    nodes[p].link_mean_ns = mean_ns;
    inst[0].tx_wire[p] = links[p].down;
    inst[0].rx_wire[p] = links[p].up;
    inst[0].link_up[p] = 1;
    inst[0].master_port[p] = 1;
    nodes[p].run();
  end
endtask

task automatic test_trace_large();
  localparam int ROUNDS = 6;
  localparam real ROUND_NS = 200_000.0;
  localparam int ANN_CYCLES = 4000;
  logic [31:0] role;
  logic [31:0] status;
  logic [31:0] underrun;
  logic [31:0] trace_drop;
  start_watchdog(2_000_000);
  hops = 1;
  build_line(1, 100.0);
  sizes_attach_neighbours(100.0);
  gm.announce_interval_ns = 1.0e12;
  partner.initiate_pdelay = 0;
  sizes_trace_current.delete();
  sizes_trace_current.push_back(gm.clock_id);
  sizes_trace_previous = sizes_trace_current;
  sizes_trace_round = -1;
  sizes_trace_wrong = 0;
  sizes_announce_stop = 0;
  for (int p = 0; p < NP; p++) begin
    sizes_trace_matched[p] = 0;
    sizes_trace_total[p] = 0;
  end
  $display("trace_large: %0d ports, slave port 0, master ports 1 to %0d", NP, NP - 1);
  if (NP < 3) inst[0].error($sformatf("trace_large needs more than two ports, the build has %0d", NP));

  // Configure every port, slave on 0 and master elsewhere
  power_up(1);
  configure(0);
  role = ROLE_SLAVE;
  for (int p = 1; p < NP; p++) role |= ROLE_MASTER << (2 * p);
  for (int p = 2; p < NP; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)});
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  apb_write(0, PORT_ROLE(0), role);
  apb_write(0, ANN_INTERVAL(0), ANN_CYCLES);
  apb_write(0, PD_TIMEOUT, 10000);
  apb_write(0, PD_INTERVAL, 20000);
  gm.run();
  partner.run();
  for (int p = 1; p < NP; p++) begin
    automatic int port = p;
    fork
      sizes_trace_monitor(port);
    join_none
  end
  fork
    sizes_announce_sender(25_000.0);
  join_none

  // Wait until every port is asCapable
  wait_ns(2.0e6);
  for (int p = 0; p < NP; p++) begin
    apb_read(0, PD_STATUS(p), status);
    if (!status[0]) inst[0].error($sformatf("port %0d not asCapable after 2 ms", p));
  end
  $display("trace_large: %0d Announces with the one-entry trace before the first round", sizes_trace_total[1]);

  // Change the received trace every round, long and short in turn
  for (int round = 0; round < ROUNDS; round++) begin
    int length;
    logic [63:0] next[$];
    length = (round % 2 == 0) ? 63 : 20 + 7 * round;
    next.push_back(gm.clock_id);
    for (int k = 1; k < length; k++) next.push_back({32'h00_1B_19_FF, 16'h2000 + 16'(round), 16'(k)});
    sizes_trace_previous = sizes_trace_current;
    sizes_trace_current = next;
    sizes_trace_round = round;
    for (int p = 0; p < NP; p++) sizes_trace_matched[p] = 0;
    $display("trace_large: round %0d, slave port receives a pathTrace of %0d entries", round, length);
    wait_ns(ROUND_NS);
    for (int p = 1; p < NP; p++) begin
      if (sizes_trace_matched[p] == 0) begin
        inst[0].error($sformatf("round %0d: port %0d relayed no Announce with the round's pathTrace", round, p));
      end
    end
    $display("trace_large: round %0d, matched Announces per master port: %0s", round,
             sizes_trace_counts(sizes_trace_matched));
  end
  sizes_announce_stop = 1;

  // Check the underrun counters and the frame ends
  for (int p = 0; p < NP; p++) begin
    apb_read(0, PORT_REG(p, 'h250), underrun);
    if (underrun != 0) inst[0].error($sformatf("port %0d TRACE_UNDERRUN %0d", p, underrun));
    if (inst[0].tx_err_frames[p] != 0) inst[0].error($sformatf("port %0d sent %0d frames ending with err", p, inst[0].tx_err_frames[p]));
  end
  apb_read(0, PORT_RX(0, 'h38), trace_drop);
  $display("trace_large: Announces per master port %0s, wrong pathTrace %0d, RX_TRACE_DROP on port 0 %0d",
           sizes_trace_counts(sizes_trace_total), sizes_trace_wrong, trace_drop);
  if (sizes_trace_wrong != 0) inst[0].error($sformatf("%0d relayed Announces with a wrong pathTrace", sizes_trace_wrong));
  finish(1);
endtask

function automatic string sizes_trace_counts(int counts[NP]);
  string text;
  text = "";
  for (int p = 1; p < NP; p++) text = {text, $sformatf(" %0d", counts[p])};
  return text;
endfunction

// ------------------------------------------------------------------
// fifo_brim

localparam int BRIM_KIND_REQ = 0;
localparam int BRIM_KIND_PAIR = 1;
localparam int BRIM_KIND_ONE_STEP = 2;
localparam int BRIM_KIND_ANNOUNCE = 3;
localparam int BRIM_KIND_SIGNALING = 4;
localparam int BRIM_CLASSES = `ATW_NUM_CLASSES;

atw_node brim_sender[NP];
logic [15:0] brim_seq[NP];
longint brim_push[NP * BRIM_CLASSES][$];
bit brim_in_frame[NP];
longint brim_last_eof;
int brim_sof_count;
atw_fine_t brim_req_t2[NP][logic [15:0]];
logic [79:0] brim_req_src[NP][logic [15:0]];
atw_fine_t brim_resp_t3[NP][logic [15:0]];
int brim_resp_checked[NP];
int brim_rfu_checked[NP];
int brim_slave_kinds[$];
int brim_other_kinds[$];
int brim_senders_done;

// Counters that account for every descriptor, totals since reset
typedef struct {
  longint drop[NP * BRIM_CLASSES];
  longint pd_taken[NP];
  longint sync_taken;
  longint announce_taken;
} brim_counts_t;

// Record the push cycle of every descriptor-making frame from PHY RX
task automatic brim_rx_monitor(int p);
  atw_beat_t beat;
  atw_bytes_t bytes;
  longint last_cycle;
  longint sof_cycle;
  int sof_phase;
  last_cycle = -1;
  brim_in_frame[p] = 0;
  forever begin
    @(posedge clk[0]);
    if (inst[0].rx_history[p].size() == 0) continue;
    beat = inst[0].rx_history[p][$];
    if (beat.cycle == last_cycle || !beat.valid) continue;
    last_cycle = beat.cycle;
    if (beat.sof) begin
      bytes.delete();
      brim_in_frame[p] = 1;
      brim_sof_count++;
      sof_cycle = beat.cycle;
      sof_phase = beat.phase;
    end
    if (!brim_in_frame[p]) continue;
    bytes.push_back(beat.data[15:8]);
    if (!(beat.eof && beat.odd)) bytes.push_back(beat.data[7:0]);
    if (beat.eof) begin
      brim_in_frame[p] = 0;
      brim_last_eof = beat.cycle;
      if (!beat.err && atw_fcs_ok(bytes)) brim_rx_frame(p, bytes, sof_cycle, sof_phase, beat.cycle + 2);
    end
  end
endtask

function automatic void brim_rx_frame(int p, atw_bytes_t bytes, longint sof_cycle, int phase, longint push);
  atw_parsed_t parsed;
  parsed = atw_parse(bytes);
  if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2) return;
  case (parsed.msg.msg_type)
    `ATW_MSG_PDELAY_REQ: begin
      brim_push[p*BRIM_CLASSES+`ATW_CLASS_PDELAY].push_back(push);
      if (inst[0].local_valid) begin
        brim_req_t2[p][parsed.msg.seq] = inst[0].ingress_ts(p, sof_cycle, phase);
        brim_req_src[p][parsed.msg.seq] = parsed.msg.src_id;
      end
    end
    `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU: brim_push[p*BRIM_CLASSES+`ATW_CLASS_PDELAY].push_back(push);
    `ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP: brim_push[p*BRIM_CLASSES+`ATW_CLASS_SYNC].push_back(push);
    `ATW_MSG_ANNOUNCE, `ATW_MSG_SIGNALING: brim_push[p*BRIM_CLASSES+`ATW_CLASS_ANNOUNCE].push_back(push);
    default: ;
  endcase
endfunction

// Hold every Pdelay_Resp and Pdelay_Resp_Follow_Up of one port to the testbench times
task automatic brim_resp_monitor(int p);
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
    if (!parsed.is_ptp) continue;
    brim_check_resp(p, parsed.msg, inst[0].egress_ts(p, cycle, phase));
  end
endtask

function automatic void brim_check_resp(int p, atw_msg_t msg, atw_fine_t egress);
  atw_fine_t sent;
  atw_ivl_t diff;
  logic [15:0] seq;
  seq = msg.seq;
  sent = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(msg.corr);
  case (msg.msg_type)
    `ATW_MSG_PDELAY_RESP: begin
      if (!brim_req_t2[p].exists(seq)) begin
        inst[0].error($sformatf("port %0d Pdelay_Resp seq %0d answers no Pdelay_Req seen on the port", p, seq));
        return;
      end
      if (msg.req_id != brim_req_src[p][seq]) begin
        inst[0].error($sformatf("port %0d Pdelay_Resp seq %0d requestingPortIdentity %h, request from %h", p,
                                seq, msg.req_id, brim_req_src[p][seq]));
      end
      diff = atw_fine_to_ivl(sent - brim_req_t2[p][seq]);
      if (diff < -TOLERANCE_LSB || diff > TOLERANCE_LSB) begin
        inst[0].error($sformatf("port %0d Pdelay_Resp seq %0d t2 %0.5f ns, request ingress %0.5f ns", p, seq,
                                fine_to_ns(sent), fine_to_ns(brim_req_t2[p][seq])));
      end
      brim_req_t2[p].delete(seq);
      brim_resp_t3[p][seq] = egress;
      brim_resp_checked[p]++;
    end
    `ATW_MSG_PDELAY_RFU: begin
      if (!brim_resp_t3[p].exists(seq)) begin
        inst[0].error($sformatf("port %0d Pdelay_Resp_Follow_Up seq %0d without its Pdelay_Resp", p, seq));
        return;
      end
      diff = atw_fine_to_ivl(sent - brim_resp_t3[p][seq]);
      if (diff < -TOLERANCE_LSB || diff > TOLERANCE_LSB) begin
        inst[0].error($sformatf("port %0d Pdelay_Resp_Follow_Up seq %0d t3 %0.5f ns, Pdelay_Resp egress %0.5f ns",
                                p, seq, fine_to_ns(sent), fine_to_ns(brim_resp_t3[p][seq])));
      end
      brim_resp_t3[p].delete(seq);
      brim_rfu_checked[p]++;
    end
    default: ;
  endcase
endfunction

// Attach a responding neighbour to every port above 1
task automatic brim_attach_neighbours(real mean_ns);
  for (int p = 2; p < NP; p++) begin
    atw_link side;
    atw_node node;
    side = new($sformatf("side%0d", p));
    side.set_delay(mean_ns, 0.0);
    side.down.to_model = 1;
    node = new($sformatf("neighbour%0d", p), 64'h00_1B_19_FF_FE_00_0D_00 | 64'(p));
    node.rx_wire = side.down;
    node.tx_wire = side.up;
    node.link_mean_ns = mean_ns;
    inst[0].tx_wire[p] = side.down;
    inst[0].rx_wire[p] = side.up;
    inst[0].link_up[p] = 1;
    inst[0].master_port[p] = 1;
    node.run();
    brim_sender[p] = node;
  end
endtask

// Send one frame of the given kind, or a two-step pair, on PHY RX of port p
task automatic brim_send(int p, int kind);
  atw_node node;
  atw_msg_t msg;
  atw_msg_t follow_up;
  atw_fine_t origin;
  logic [79:0] wts;
  real depart;
  node = brim_sender[p];
  brim_seq[p]++;
  case (kind)
    BRIM_KIND_REQ: begin
      msg = node.new_msg(`ATW_MSG_PDELAY_REQ);
      msg.seq = brim_seq[p];
      node.send_raw(node.frame_of(msg), 0, 0.0, depart);
    end
    BRIM_KIND_PAIR, BRIM_KIND_ONE_STEP: begin
      // Use the grandmaster's own sequence on the slave port, so the relay model pairs the burst
      msg = node.new_msg(`ATW_MSG_SYNC);
      msg.log_int = gm.log_sync;
      if (p == 0) begin
        gm.sync_seq++;
        msg.seq = gm.sync_seq;
      end else begin
        msg.seq = brim_seq[p];
      end
      if (kind == BRIM_KIND_ONE_STEP) begin
        msg.flags[`ATW_FLAG_TWO_STEP] = 1'b0;
        msg.fu_tlv = 1;
        wait_until_ns(node.tx_wire.free_ns - node.tx_wire.delay_ns);
        origin = node.osc.local_fine(now_ns());
        wts = atw_fine_to_wts(origin);
        msg.origin = wts;
        msg.corr = atw_fine_to_ivl(origin - atw_wts_to_fine(wts));
        node.send_raw(node.frame_of(msg), 0, 0.0, depart);
      end else begin
        node.send_raw(node.frame_of(msg), 0, 0.0, depart);
        origin = node.osc.local_fine(depart);
        wts = atw_fine_to_wts(origin);
        follow_up = node.new_msg(`ATW_MSG_FOLLOW_UP);
        follow_up.seq = msg.seq;
        follow_up.log_int = gm.log_sync;
        follow_up.origin = wts;
        follow_up.corr = atw_fine_to_ivl(origin - atw_wts_to_fine(wts));
        node.send_raw(node.frame_of(follow_up), 0, 0.0, depart);
      end
      if (p == 0) gm.good_origins.push_back(atw_wts_to_fine(wts));
    end
    BRIM_KIND_ANNOUNCE: begin
      msg = node.new_msg(`ATW_MSG_ANNOUNCE);
      msg.seq = brim_seq[p];
      msg.log_int = gm.log_announce;
      msg.flags[3] = 1'b1;
      msg.utc_offset = 16'd37;
      msg.prio1 = gm.prio1;
      msg.quality = gm.quality;
      msg.prio2 = gm.prio2;
      msg.gm_id = gm.clock_id;
      msg.steps = gm.steps_removed;
      msg.time_source = 8'h20;
      msg.trace_len = 1;
      msg.trace[0] = gm.clock_id;
      node.send_raw(node.frame_of(msg), 0, 0.0, depart);
    end
    default: begin
      msg = node.new_msg(`ATW_MSG_SIGNALING);
      msg.seq = brim_seq[p];
      node.send_raw(node.frame_of(msg), 0, 0.0, depart);
    end
  endcase
endtask

// Send count items back to back on every port at once, each port cycling through its kinds
task automatic brim_flood(int count, int slave_kinds[$], int other_kinds[$]);
  brim_slave_kinds = slave_kinds;
  brim_other_kinds = other_kinds;
  brim_senders_done = 0;
  for (int p = 0; p < NP; p++) begin
    automatic int port = p;
    fork
      brim_port_flood(port, count);
    join_none
  end

  // Count the senders home rather than wait fork, which would also wait for the monitors
  wait (brim_senders_done == NP);
endtask

task automatic brim_port_flood(int p, int count);
  for (int n = 0; n < count; n++) begin
    if (p == 0) brim_send(p, brim_slave_kinds[n%brim_slave_kinds.size()]);
    else brim_send(p, brim_other_kinds[n%brim_other_kinds.size()]);
  end
  brim_senders_done++;
endtask

// Read every descriptor counter once no descriptor can still wait in a front end
task automatic brim_snapshot(output brim_counts_t counts);
  logic [31:0] value;
  longint quiet;
  int sofs;
  quiet = atw_class_pop_bound(`ATW_CLASS_SYNC, NP) + 8;
  for (int attempt = 0; attempt < 200; attempt++) begin
    bit busy;
    busy = 1;
    while (busy) begin
      wait_cycles(0, 1);
      busy = inst[0].cycle - brim_last_eof < quiet;
      for (int p = 0; p < NP; p++) if (brim_in_frame[p]) busy = 1;
    end
    sofs = brim_sof_count;
    for (int p = 0; p < NP; p++) begin
      apb_read(0, PORT_RX(p, RX_DROP_PDELAY), value);
      counts.drop[p*BRIM_CLASSES+`ATW_CLASS_PDELAY] = value;
      apb_read(0, PORT_RX(p, 'h30), value);
      counts.drop[p*BRIM_CLASSES+`ATW_CLASS_SYNC] = value;
      apb_read(0, PORT_RX(p, 'h34), value);
      counts.drop[p*BRIM_CLASSES+`ATW_CLASS_ANNOUNCE] = value;
      counts.pd_taken[p] = 0;
      apb_read(0, PD_PORT(p, 'h24), value);
      counts.pd_taken[p] += value;
      apb_read(0, PD_PORT(p, 'h14), value);
      counts.pd_taken[p] += value;
      apb_read(0, PD_PORT(p, 'h18), value);
      counts.pd_taken[p] += value;
    end
    apb_read(0, SYNC_RX_SYNC(0), value);
    counts.sync_taken = value;
    apb_read(0, SYNC_RX_FU(0), value);
    counts.sync_taken += value;
    apb_read(0, BMCA_REG(0, 'h60), value);
    counts.announce_taken = value;
    apb_read(0, BMCA_REG(0, 'h78), value);
    counts.announce_taken += value;
    if (brim_sof_count == sofs) return;
  end
  inst[0].error("no quiet time on PHY RX for a counter snapshot");
endtask

function automatic longint brim_frames(int p, int class_index);
  return longint'(brim_push[p*BRIM_CLASSES+class_index].size());
endfunction

function automatic longint brim_drops(brim_counts_t counts, int class_index);
  longint sum;
  sum = 0;
  for (int p = 0; p < NP; p++) sum += counts.drop[p*BRIM_CLASSES+class_index];
  return sum;
endfunction

// Compare every class with the model: frames equal taken plus dropped, drops within the bound
task automatic brim_check(string phase, brim_counts_t earlier, brim_counts_t later, longint frames_before[NP * BRIM_CLASSES]);
  string class_name[BRIM_CLASSES] = '{"pdelay", "sync", "announce"};
  longint frames;
  longint taken;
  longint dropped;
  longint phase_drops;
  logic [31:0] irq;
  phase_drops = 0;

  // Check the pdelay class port by port
  for (int p = 0; p < NP; p++) begin
    longint bound;
    int allowed;
    int index;
    index = p * BRIM_CLASSES + `ATW_CLASS_PDELAY;
    frames = brim_frames(p, `ATW_CLASS_PDELAY);
    dropped = later.drop[index];
    bound = atw_class_pop_bound(`ATW_CLASS_PDELAY, NP);
    allowed = atw_class_drop_bound(brim_push[index], `ATW_CLASS_FIFO_DEPTH, bound);
    phase_drops += dropped - earlier.drop[index];
    $display("fifo_brim: %s, port %0d pdelay, %0d frames (+%0d), taken %0d (+%0d), RX_DROP_PDELAY %0d (+%0d), model at most %0d",
             phase, p, frames, frames - frames_before[index], later.pd_taken[p], later.pd_taken[p] - earlier.pd_taken[p],
             dropped, dropped - earlier.drop[index], allowed);
    if (dropped != longint'(atw_class_drops(int'(frames), int'(later.pd_taken[p])))) begin
      inst[0].error($sformatf("%s: port %0d RX_DROP_PDELAY %0d, %0d frames less %0d taken", phase, p, dropped,
                              frames, later.pd_taken[p]));
    end
    if (dropped > allowed) begin
      inst[0].error($sformatf("%s: port %0d lost %0d pdelay descriptors, the %0d-cycle bound allows %0d", phase,
                              p, dropped, bound, allowed));
    end
  end

  // Check the sync and announce classes over all ports, their engines count per domain
  for (int c = `ATW_CLASS_SYNC; c < BRIM_CLASSES; c++) begin
    longint added;
    frames = 0;
    added = 0;
    for (int p = 0; p < NP; p++) begin
      frames += brim_frames(p, c);
      added += brim_frames(p, c) - frames_before[p*BRIM_CLASSES+c];
    end
    taken = (c == `ATW_CLASS_SYNC) ? later.sync_taken : later.announce_taken;
    dropped = brim_drops(later, c);
    phase_drops += dropped - brim_drops(earlier, c);
    $display("fifo_brim: %s, %s class, %0d frames (+%0d), taken %0d (+%0d), dropped %0d (+%0d)", phase,
             class_name[c], frames, added, taken,
             taken - ((c == `ATW_CLASS_SYNC) ? earlier.sync_taken : earlier.announce_taken), dropped,
             dropped - brim_drops(earlier, c));
    if (dropped != longint'(atw_class_drops(int'(frames), int'(taken)))) begin
      inst[0].error($sformatf("%s: %s class dropped %0d, %0d frames less %0d taken", phase, class_name[c],
                              dropped, frames, taken));
    end
    for (int p = 0; p < NP; p++) begin
      longint bound;
      int allowed;
      int index;
      index = p * BRIM_CLASSES + c;
      bound = atw_class_pop_bound(c, NP);
      if (bound < 0) continue;
      allowed = atw_class_drop_bound(brim_push[index], `ATW_CLASS_FIFO_DEPTH, bound);
      if (brim_frames(p, c) != frames_before[index]) begin
        $display("fifo_brim: %s, port %0d %s, RX_DROP %0d, model at most %0d with the %0d-cycle bound", phase, p,
                 class_name[c], later.drop[index], allowed, bound);
      end
      if (later.drop[index] > allowed) begin
        inst[0].error($sformatf("%s: port %0d lost %0d %s descriptors, the %0d-cycle bound allows %0d", phase, p,
                                later.drop[index], class_name[c], bound, allowed));
      end
    end
  end

  // Check that IRQ bit 9 follows the drops of the phase
  apb_read(0, IRQ_STATUS, irq);
  $display("fifo_brim: %s, %0d descriptors dropped in the phase, IRQ bit 9 %0d", phase, phase_drops, irq[9]);
  if (irq[9] != (phase_drops != 0)) inst[0].error($sformatf("%s: IRQ bit 9 is %0d with %0d drops", phase, irq[9], phase_drops));
endtask

// Run one burst phase between two snapshots
task automatic brim_phase(string phase, int count, int slave_kinds[$], int other_kinds[$], ref brim_counts_t counts);
  brim_counts_t earlier;
  longint frames_before[NP * BRIM_CLASSES];
  earlier = counts;
  for (int k = 0; k < NP * BRIM_CLASSES; k++) frames_before[k] = longint'(brim_push[k].size());
  apb_write(0, IRQ_STATUS, 32'h0000_0200);
  $display("fifo_brim: %s, %0d items back to back on each of %0d ports", phase, count, NP);
  brim_flood(count, slave_kinds, other_kinds);
  wait_ns(60_000.0);
  brim_snapshot(counts);
  brim_check(phase, earlier, counts, frames_before);
endtask

task automatic test_fifo_brim();
  localparam int BURST = 48;
  localparam int RECOVERY_REQS = 4;
  brim_counts_t counts;
  brim_counts_t earlier;
  longint frames_before[NP * BRIM_CLASSES];
  int dropped_after;
  longint phase_drops;
  int resp_total;
  logic [31:0] irq;
  logic [31:0] role;
  logic [31:0] status;
  int resp_before[NP];
  int rfu_before[NP];
  int relay_before;
  int req_kinds[$];
  int sync_kinds[$];
  int announce_kinds[$];
  int mixed_kinds[$];
  start_watchdog(2_000_000);
  hops = 1;
  build_line(1, 100.0);
  brim_sender[0] = gm;
  brim_sender[1] = partner;
  brim_attach_neighbours(100.0);
  partner.initiate_pdelay = 0;
  brim_last_eof = 0;
  brim_sof_count = 0;
  dropped_after = 0;
  for (int p = 0; p < NP; p++) begin
    brim_seq[p] = 16'd7000;
    brim_resp_checked[p] = 0;
    brim_rfu_checked[p] = 0;
  end
  $display("fifo_brim: %0d ports, %0d domains, FIFO_DEPTH %0d, class FIFO depth %0d", NP, ND, FIFO_DEPTH,
           `ATW_CLASS_FIFO_DEPTH);
  $display("fifo_brim: pop bounds %0d cycles (pdelay) and %0d cycles (sync), none stated for announce",
           atw_class_pop_bound(`ATW_CLASS_PDELAY, NP), atw_class_pop_bound(`ATW_CLASS_SYNC, NP));

  // Record PHY RX before the configuration. Every port sends its first
  // Pdelay_Req when CLOCK_ID is set, and at 8 ports the neighbours answer it
  // while the remaining configuration writes are still on the bus.
  power_up(1);
  for (int p = 0; p < NP; p++) begin
    automatic int port = p;
    fork
      brim_rx_monitor(port);
    join_none
  end

  // Configure port 0 slave and every other port master
  configure(0);
  role = ROLE_SLAVE;
  for (int p = 1; p < NP; p++) role |= ROLE_MASTER << (2 * p);
  for (int p = 2; p < NP; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)});
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  apb_write(0, PORT_ROLE(0), role);
  apb_write(0, PD_TIMEOUT, 10000);
  apb_write(0, PD_INTERVAL, 20000);
  gm.run();
  partner.run();
  for (int p = 0; p < NP; p++) begin
    automatic int port = p;
    fork
      brim_resp_monitor(port);
    join_none
  end

  // Settle peer delay and the relay
  wait_ns(2.0e6);
  for (int p = 0; p < NP; p++) begin
    apb_read(0, PD_STATUS(p), status);
    if (!status[0]) inst[0].error($sformatf("port %0d not asCapable before the bursts", p));
  end
  $display("fifo_brim: settled, %0d Follow_Ups relayed", inst[0].relay_checked);

  // Pause the grandmaster so that only the bursts reach port 0
  gm.enabled = 0;
  wait_ns(20_000.0);
  brim_snapshot(counts);

  // Balance every counter against the frames since the core reset
  for (int k = 0; k < NP * BRIM_CLASSES; k++) begin
    earlier.drop[k] = 0;
    frames_before[k] = 0;
  end
  for (int p = 0; p < NP; p++) earlier.pd_taken[p] = 0;
  earlier.sync_taken = 0;
  earlier.announce_taken = 0;
  brim_check("settled", earlier, counts, frames_before);

  // Flood each class on every port at once, then all classes together
  req_kinds = '{BRIM_KIND_REQ};
  sync_kinds = '{BRIM_KIND_PAIR, BRIM_KIND_PAIR, BRIM_KIND_ONE_STEP, BRIM_KIND_ONE_STEP};
  announce_kinds = '{BRIM_KIND_ANNOUNCE, BRIM_KIND_SIGNALING};
  mixed_kinds = '{BRIM_KIND_REQ, BRIM_KIND_PAIR, BRIM_KIND_ANNOUNCE, BRIM_KIND_ONE_STEP, BRIM_KIND_SIGNALING};
  brim_phase("pdelay flood", BURST, req_kinds, req_kinds, counts);
  brim_phase("sync flood", BURST, sync_kinds, sync_kinds, counts);
  brim_phase("announce flood", BURST, announce_kinds, announce_kinds, counts);
  brim_phase("mixed flood", BURST, sync_kinds, mixed_kinds, counts);
  gm.enabled = 1;

  // Check that every port answers spaced requests and the relay resumes
  relay_before = inst[0].relay_checked;
  for (int p = 0; p < NP; p++) begin
    resp_before[p] = brim_resp_checked[p];
    rfu_before[p] = brim_rfu_checked[p];
  end
  earlier = counts;
  for (int k = 0; k < NP * BRIM_CLASSES; k++) frames_before[k] = longint'(brim_push[k].size());
  apb_write(0, IRQ_STATUS, 32'h0000_0200);
  $display("fifo_brim: recovery, %0d Pdelay_Req spaced by 30 us on each port, grandmaster resumed", RECOVERY_REQS);
  for (int n = 0; n < RECOVERY_REQS; n++) begin
    for (int p = 0; p < NP; p++) begin
      automatic int port = p;
      fork
        brim_send(port, BRIM_KIND_REQ);
      join_none
    end
    wait_ns(30_000.0);
  end
  wait_ns(8.0 * SYNC_NS);
  brim_snapshot(counts);
  brim_check("recovery", earlier, counts, frames_before);
  for (int k = 0; k < NP * BRIM_CLASSES; k++) if (counts.drop[k] != earlier.drop[k]) dropped_after++;
  if (dropped_after != 0) inst[0].error("descriptors dropped at the normal rate after the bursts");
  for (int p = 0; p < NP; p++) begin
    $display("fifo_brim: recovery, port %0d answered %0d of %0d spaced Pdelay_Req, %0d Pdelay_Resp_Follow_Up", p,
             brim_resp_checked[p] - resp_before[p], RECOVERY_REQS, brim_rfu_checked[p] - rfu_before[p]);
    if (brim_resp_checked[p] - resp_before[p] < RECOVERY_REQS) inst[0].error($sformatf("port %0d left spaced Pdelay_Req unanswered after the bursts", p));
    if (brim_rfu_checked[p] - rfu_before[p] < RECOVERY_REQS) inst[0].error($sformatf("port %0d sent too few Pdelay_Resp_Follow_Up after the bursts", p));
    apb_read(0, PD_STATUS(p), status);
    if (!status[0]) inst[0].error($sformatf("port %0d not asCapable after the bursts", p));
  end
  $display("fifo_brim: recovery, %0d Follow_Ups relayed on %0d master ports, %0d relayed in all, %0d failed",
           inst[0].relay_checked - relay_before, NP - 1, inst[0].relay_checked, inst[0].relay_failed);
  if (inst[0].relay_checked - relay_before < 4 * (NP - 1)) inst[0].error("the relay did not resume after the bursts");

  // Stop the pdelay engine, which is the one stall the interface states, and flood every port
  apb_write(0, PD_CFG, 0);
  wait_ns(20_000.0);
  earlier = counts;
  for (int k = 0; k < NP * BRIM_CLASSES; k++) frames_before[k] = longint'(brim_push[k].size());
  resp_total = 0;
  for (int p = 0; p < NP; p++) resp_total += brim_resp_checked[p];
  apb_write(0, IRQ_STATUS, 32'h0000_0200);
  $display("fifo_brim: ENABLE clear, %0d Pdelay_Req back to back on each of %0d ports", BURST, NP);
  brim_flood(BURST, req_kinds, req_kinds);
  wait_ns(60_000.0);
  brim_snapshot(counts);
  apb_read(0, IRQ_STATUS, irq);
  for (int p = 0; p < NP; p++) begin
    int index;
    index = p * BRIM_CLASSES + `ATW_CLASS_PDELAY;
    $display("fifo_brim: ENABLE clear, port %0d, %0d pdelay frames, taken +%0d, RX_DROP_PDELAY +%0d", p,
             brim_push[index].size() - frames_before[index], counts.pd_taken[p] - earlier.pd_taken[p],
             counts.drop[index] - earlier.drop[index]);
  end
  $display("fifo_brim: ENABLE clear, IRQ bit 9 %0d", irq[9]);

  // Check that the stopped engine takes no descriptor into RX_REQ, RX_RESP or
  // RX_RESP_FU. It reads its class at the normal rate, so a drop from a full
  // class is counted as under a flood with ENABLE set, within
  // atw_class_drop_bound of the flood's push cycles and the NUM_PORTS x 27
  // bound, which is 0 at 2 and 4 ports.
  phase_drops = 0;
  for (int p = 0; p < NP; p++) begin
    longint flood_push[$];
    int allowed;
    int index;
    index = p * BRIM_CLASSES + `ATW_CLASS_PDELAY;
    flood_push = brim_push[index][int'(frames_before[index]):$];
    allowed = atw_class_drop_bound(flood_push, `ATW_CLASS_FIFO_DEPTH, atw_class_pop_bound(`ATW_CLASS_PDELAY, NP));
    phase_drops += counts.drop[index] - earlier.drop[index];
    $display("fifo_brim: ENABLE clear, port %0d, RX_DROP_PDELAY +%0d, service bound allows %0d", p,
             counts.drop[index] - earlier.drop[index], allowed);
    if (counts.pd_taken[p] != earlier.pd_taken[p]) begin
      inst[0].error($sformatf("ENABLE clear: port %0d counted %0d pdelay descriptors in RX_REQ, RX_RESP or RX_RESP_FU",
                              p, counts.pd_taken[p] - earlier.pd_taken[p]));
    end
    if (counts.drop[index] - earlier.drop[index] > allowed) begin
      inst[0].error($sformatf("ENABLE clear: port %0d RX_DROP_PDELAY +%0d, the %0d-cycle bound allows %0d", p,
                              counts.drop[index] - earlier.drop[index], atw_class_pop_bound(`ATW_CLASS_PDELAY, NP),
                              allowed));
    end
  end

  // Check that IRQ bit 9 follows the drops, as for any full class
  if (irq[9] != (phase_drops != 0)) begin
    inst[0].error($sformatf("ENABLE clear: IRQ bit 9 is %0d with %0d drops", irq[9], phase_drops));
  end
  for (int p = 0; p < NP; p++) resp_total -= brim_resp_checked[p];
  if (resp_total != 0) inst[0].error($sformatf("%0d Pdelay_Resp sent while ENABLE was clear", -resp_total));

  // Forget the requests that arrived while stopped, so a late answer to any of them fails
  for (int p = 0; p < NP; p++) begin
    brim_req_t2[p].delete();
    brim_req_src[p].delete();
  end
  apb_write(0, PD_CFG, 1);
  wait_ns(100_000.0);
  $display("fifo_brim: ENABLE set again, no answer to a request of the stopped engine");
  finish(1);
endtask
