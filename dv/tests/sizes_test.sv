// Eight-port pathTrace relay and class FIFO brim

// ------------------------------------------------------------------
// Shared state

int sizes_pdelay_frames[NP];
int sizes_sync_frames[NP];
atw_fine_t sizes_req_t2[logic [15:0]];
logic [79:0] sizes_req_src[logic [15:0]];
atw_fine_t sizes_resp_t3[logic [15:0]];
int sizes_resp_checked;
int sizes_rfu_checked;

logic [63:0] sizes_trace_current[$];
logic [63:0] sizes_trace_previous[$];
int sizes_trace_round;
int sizes_trace_matched[NP];
int sizes_trace_total[NP];
int sizes_trace_wrong;
bit sizes_announce_stop;

// Count the descriptor-making frames of one port from its own PHY RX beats
task automatic sizes_rx_monitor(int p);
  atw_beat_t beat;
  atw_bytes_t bytes;
  longint last_cycle;
  longint sof_cycle;
  int sof_phase;
  bit in_frame;
  in_frame = 0;
  last_cycle = -1;
  forever begin
    @(posedge clk[0]);
    if (inst[0].rx_history[p].size() == 0) continue;
    beat = inst[0].rx_history[p][$];
    if (beat.cycle == last_cycle || !beat.valid) continue;
    last_cycle = beat.cycle;
    if (beat.sof) begin
      bytes.delete();
      in_frame = 1;
      sof_cycle = beat.cycle;
      sof_phase = beat.phase;
    end
    if (!in_frame) continue;
    bytes.push_back(beat.data[15:8]);
    if (!(beat.eof && beat.odd)) bytes.push_back(beat.data[7:0]);
    if (beat.eof) begin
      in_frame = 0;
      if (!beat.err && atw_fcs_ok(bytes)) sizes_rx_frame(p, bytes, sof_cycle, sof_phase);
    end
  end
endtask

function automatic void sizes_rx_frame(int p, atw_bytes_t bytes, longint sof_cycle, int phase);
  atw_parsed_t parsed;
  parsed = atw_parse(bytes);
  if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2) return;
  case (parsed.msg.msg_type)
    `ATW_MSG_PDELAY_REQ: begin
      sizes_pdelay_frames[p]++;
      if (p == 1 && inst[0].local_valid) begin
        sizes_req_t2[parsed.msg.seq] = inst[0].ingress_ts(p, sof_cycle, phase);
        sizes_req_src[parsed.msg.seq] = parsed.msg.src_id;
      end
    end
    `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU: sizes_pdelay_frames[p]++;
    `ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP: sizes_sync_frames[p]++;
    default: ;
  endcase
endfunction

// Hold every Pdelay_Resp and Pdelay_Resp_Follow_Up on port 1 to the testbench times
task automatic sizes_resp_monitor();
  atw_bytes_t frame;
  longint cycle;
  int phase;
  real edge_ns;
  real depart_ns;
  atw_fine_t tod[ND];
  atw_parsed_t parsed;
  bit err;
  forever begin
    review_next_tx(1, frame, cycle, phase, edge_ns, depart_ns, tod, err);
    if (err || !atw_fcs_ok(frame)) continue;
    parsed = atw_parse(frame);
    if (!parsed.is_ptp) continue;
    sizes_check_resp(parsed.msg, inst[0].egress_ts(1, cycle, phase));
  end
endtask

function automatic void sizes_check_resp(atw_msg_t msg, atw_fine_t egress);
  atw_fine_t sent;
  atw_ivl_t diff;
  logic [15:0] seq;
  seq = msg.seq;
  sent = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(msg.corr);
  case (msg.msg_type)
    `ATW_MSG_PDELAY_RESP: begin
      if (!sizes_req_t2.exists(seq)) begin
        inst[0].error($sformatf("Pdelay_Resp seq %0d answers no Pdelay_Req seen on port 1", seq));
        return;
      end
      if (msg.req_id != sizes_req_src[seq]) begin
        inst[0].error($sformatf("Pdelay_Resp seq %0d requestingPortIdentity %h, request from %h", seq,
                                msg.req_id, sizes_req_src[seq]));
      end
      diff = atw_fine_to_ivl(sent - sizes_req_t2[seq]);
      if (diff < -TOLERANCE_LSB || diff > TOLERANCE_LSB) begin
        inst[0].error($sformatf("Pdelay_Resp seq %0d t2 %0.5f ns, request ingress %0.5f ns", seq,
                                fine_to_ns(sent), fine_to_ns(sizes_req_t2[seq])));
      end
      sizes_req_t2.delete(seq);
      sizes_resp_t3[seq] = egress;
      sizes_resp_checked++;
    end
    `ATW_MSG_PDELAY_RFU: begin
      if (!sizes_resp_t3.exists(seq)) begin
        inst[0].error($sformatf("Pdelay_Resp_Follow_Up seq %0d without its Pdelay_Resp", seq));
        return;
      end
      diff = atw_fine_to_ivl(sent - sizes_resp_t3[seq]);
      if (diff < -TOLERANCE_LSB || diff > TOLERANCE_LSB) begin
        inst[0].error($sformatf("Pdelay_Resp_Follow_Up seq %0d t3 %0.5f ns, Pdelay_Resp egress %0.5f ns",
                                seq, fine_to_ns(sent), fine_to_ns(sizes_resp_t3[seq])));
      end
      sizes_resp_t3.delete(seq);
      sizes_rfu_checked++;
    end
    default: ;
  endcase
endfunction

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

// Read the counters that account for every descriptor of both classes
task automatic sizes_read_fifo_counters(output logic [31:0] values[8]);
  apb_read(0, PORT_RX(1, RX_DROP_PDELAY), values[0]);
  apb_read(0, PD_PORT(1, 'h24), values[1]);
  apb_read(0, PD_PORT(1, 'h14), values[2]);
  apb_read(0, PD_PORT(1, 'h18), values[3]);
  apb_read(0, PORT_RX(0, 'h30), values[4]);
  apb_read(0, SYNC_RX_SYNC(0), values[5]);
  apb_read(0, SYNC_RX_FU(0), values[6]);
  apb_read(0, PD_PORT(1, 'h34), values[7]);
endtask

// Send Sync and Follow_Up pairs back to back on the slave port
task automatic sizes_sync_burst(int pairs);
  atw_msg_t sync_msg;
  atw_msg_t follow_up;
  atw_fine_t origin;
  logic [79:0] wts;
  real depart;
  for (int n = 0; n < pairs; n++) begin
    gm.sync_seq++;
    sync_msg = gm.new_msg(`ATW_MSG_SYNC);
    sync_msg.domain_num = gm.domain_num;
    sync_msg.seq = gm.sync_seq;
    sync_msg.log_int = gm.log_sync;
    gm.send_raw(gm.frame_of(sync_msg), 0, 0.0, depart);
    origin = gm.osc.local_fine(depart);
    follow_up = gm.new_msg(`ATW_MSG_FOLLOW_UP);
    follow_up.domain_num = gm.domain_num;
    follow_up.seq = gm.sync_seq;
    follow_up.log_int = gm.log_sync;
    wts = atw_fine_to_wts(origin);
    follow_up.origin = wts;
    follow_up.corr = atw_fine_to_ivl(origin - atw_wts_to_fine(wts));
    gm.send_raw(gm.frame_of(follow_up), 0, 0.0, depart);
    gm.good_origins.push_back(atw_wts_to_fine(wts));
  end
endtask

// Send valid Pdelay_Req frames on port 1, back to back with gap 0
task automatic sizes_pdelay_burst(int count, logic [15:0] first_seq, real gap_ns);
  atw_msg_t req;
  real depart;
  for (int n = 0; n < count; n++) begin
    req = partner.new_msg(`ATW_MSG_PDELAY_REQ);
    req.seq = first_seq + 16'(n);
    partner.send_raw(partner.frame_of(req), 0, 0.0, depart);
    if (gap_ns > 0.0) wait_ns(gap_ns);
  end
endtask

task automatic test_fifo_brim();
  localparam int REQ_BURST = 48;
  localparam int SYNC_PAIRS = 24;
  localparam int RECOVERY_REQS = 4;
  logic [31:0] start_count[8];
  logic [31:0] end_count[8];
  logic [31:0] irq;
  logic [31:0] status;
  int frames_before;
  int frames;
  int taken;
  int dropped;
  int resp_before;
  int rfu_before;
  int relay_before;
  int syncs_before;
  start_watchdog(2_000_000);
  hops = 1;
  build_line(1, 100.0);
  partner.initiate_pdelay = 0;
  sizes_resp_checked = 0;
  sizes_rfu_checked = 0;
  for (int p = 0; p < NP; p++) begin
    sizes_pdelay_frames[p] = 0;
    sizes_sync_frames[p] = 0;
  end
  $display("fifo_brim: %0d ports, %0d domains, FIFO_DEPTH %0d, class FIFO depth %0d", NP, ND,
           FIFO_DEPTH, `ATW_CLASS_FIFO_DEPTH);
  power_up(1);
  configure(0);
  apb_write(0, PD_TIMEOUT, 10000);
  apb_write(0, PD_INTERVAL, 20000);
  gm.run();
  partner.run();
  for (int p = 0; p < 2; p++) begin
    automatic int port = p;
    fork
      sizes_rx_monitor(port);
    join_none
  end
  fork
    sizes_resp_monitor();
  join_none

  // Settle peer delay and the relay
  wait_ns(2.0e6);
  apb_read(0, PD_STATUS(1), status);
  if (!status[0]) inst[0].error("port 1 not asCapable before the bursts");
  $display("fifo_brim: settled, %0d Pdelay_Resp checked, %0d Follow_Ups relayed", sizes_resp_checked,
           inst[0].relay_checked);

  // Burst Pdelay_Req on port 1
  apb_write(0, IRQ_STATUS, 32'h0000_0200);
  sizes_read_fifo_counters(start_count);
  frames_before = sizes_pdelay_frames[1];
  $display("fifo_brim: %0d Pdelay_Req back to back on port 1", REQ_BURST);
  sizes_pdelay_burst(REQ_BURST, 16'd7000, 0.0);
  wait_ns(50_000.0);
  sizes_read_fifo_counters(end_count);
  apb_read(0, IRQ_STATUS, irq);
  frames = sizes_pdelay_frames[1] - frames_before;
  taken = int'(end_count[1] - start_count[1]) + int'(end_count[2] - start_count[2]) + int'(end_count[3] - start_count[3]);
  dropped = int'(end_count[0] - start_count[0]);
  $display("fifo_brim: pdelay class, %0d frames, engine took %0d (RX_REQ +%0d, RX_RESP +%0d, RX_RESP_FU +%0d), RX_DROP_PDELAY +%0d, REQ_REPEAT +%0d, IRQ bit 9 %0d",
           frames, taken, end_count[1] - start_count[1], end_count[2] - start_count[2], end_count[3] - start_count[3], dropped,
           end_count[7] - start_count[7], irq[9]);
  if (dropped != atw_class_drops(frames, taken)) begin
    inst[0].error($sformatf("RX_DROP_PDELAY +%0d, %0d frames less %0d taken gives %0d", dropped, frames,
                            taken, atw_class_drops(frames, taken)));
  end
  if (dropped == 0) inst[0].error("the Pdelay_Req burst never filled the pdelay FIFO");
  if (irq[9] != (dropped != 0)) inst[0].error($sformatf("IRQ bit 9 is %0d with %0d drops", irq[9], dropped));

  // Burst Sync and Follow_Up on port 0 with the grandmaster paused
  gm.enabled = 0;
  wait_ns(20_000.0);
  apb_write(0, IRQ_STATUS, 32'h0000_0200);
  sizes_read_fifo_counters(start_count);
  frames_before = sizes_sync_frames[0];
  $display("fifo_brim: %0d Sync and Follow_Up pairs back to back on port 0", SYNC_PAIRS);
  sizes_sync_burst(SYNC_PAIRS);
  wait_ns(30_000.0);
  sizes_read_fifo_counters(end_count);
  apb_read(0, IRQ_STATUS, irq);
  gm.enabled = 1;
  frames = sizes_sync_frames[0] - frames_before;
  taken = int'(end_count[5] - start_count[5]) + int'(end_count[6] - start_count[6]);
  dropped = int'(end_count[4] - start_count[4]);
  $display("fifo_brim: sync class, %0d frames, engine took %0d (RX_SYNC +%0d, RX_FU +%0d), RX_DROP_SYNC +%0d, IRQ bit 9 %0d",
           frames, taken, end_count[5] - start_count[5], end_count[6] - start_count[6], dropped, irq[9]);
  if (dropped != atw_class_drops(frames, taken)) begin
    inst[0].error($sformatf("RX_DROP_SYNC +%0d, %0d frames less %0d taken gives %0d", dropped, frames,
                            taken, atw_class_drops(frames, taken)));
  end
  if (dropped == 0) inst[0].error("the Sync burst never filled the sync FIFO");
  if (irq[9] != (dropped != 0)) inst[0].error($sformatf("IRQ bit 9 is %0d with %0d drops", irq[9], dropped));

  // Check that both engines recover
  resp_before = sizes_resp_checked;
  rfu_before = sizes_rfu_checked;
  relay_before = inst[0].relay_checked;
  syncs_before = partner.syncs_seen;
  sizes_read_fifo_counters(start_count);
  sizes_pdelay_burst(RECOVERY_REQS, 16'd8000, 30_000.0);
  wait_ns(8.0 * SYNC_NS);
  sizes_read_fifo_counters(end_count);
  $display("fifo_brim: recovery, %0d of %0d spaced Pdelay_Req answered with Resp and %0d with Follow_Up, %0d Follow_Ups relayed, %0d Syncs at the partner",
           sizes_resp_checked - resp_before, RECOVERY_REQS, sizes_rfu_checked - rfu_before,
           inst[0].relay_checked - relay_before, partner.syncs_seen - syncs_before);
  if (sizes_resp_checked - resp_before < RECOVERY_REQS) inst[0].error("spaced Pdelay_Req left unanswered after the burst");
  if (sizes_rfu_checked - rfu_before < RECOVERY_REQS) inst[0].error("Pdelay_Resp_Follow_Up missing after the burst");
  if (inst[0].relay_checked - relay_before < 4) inst[0].error("the relay did not resume after the Sync burst");
  if (end_count[0] != start_count[0] || end_count[4] != start_count[4]) inst[0].error("descriptors dropped at the normal rate after the bursts");
  apb_read(0, PD_STATUS(1), status);
  if (!status[0]) inst[0].error("port 1 not asCapable after the bursts");
  $display("fifo_brim: %0d Pdelay_Resp and %0d Pdelay_Resp_Follow_Up checked in all", sizes_resp_checked,
           sizes_rfu_checked);
  if (sizes_resp_checked == 0 || sizes_rfu_checked == 0) inst[0].error("no Pdelay_Resp checked");
  finish(1);
endtask
