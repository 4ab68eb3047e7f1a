// Descriptor flood on the master ports

localparam int FLOOD_SYNC = 0;
localparam int FLOOD_FU = 1;
localparam int FLOOD_ANNOUNCE = 2;
localparam int FLOOD_KINDS = 3;
localparam int FLOOD_DOMAINS = 2;
localparam int FLOOD_GM_INTERVALS = 50;
localparam int FLOOD_PRE_INTERVALS = 5;

// Relayed Announce with a two-entry pathTrace, the longest frame the instance sends here
localparam int FLOOD_LONGEST_BYTES = 102;

// The IRQ path (status in the next cycle, then the registered pin) gets 4 cycles
localparam longint FLOOD_IRQ_CYCLES = 4;

// Domain index of the grandmaster domain
localparam int FLOOD_GM_DOMAIN = 1;

typedef struct {
  longint sync_push;
  longint fu_push;
  int relayed;
  bit checked;
} flood_upstream_t;

atw_node flood_node[NP];
atw_rx_cfg_t flood_rx_cfg;
bit flood_on;
int flood_senders;
int flood_masters;
longint flood_sent[FLOOD_DOMAINS][FLOOD_KINDS];
longint flood_rx[FLOOD_DOMAINS][FLOOD_KINDS];
longint flood_rx_other;
longint flood_push[NP][$];
longint flood_last_rx_cycle;

// Upstream pairs of the slave port
longint flood_up_sync[logic [15:0]];
flood_upstream_t flood_upstream[atw_fine_t];
bit flood_relay_on;
longint flood_last_sync_push;
longint flood_last_announce_push;

// Egress of the master ports
longint flood_tx_sync[NP][logic [15:0]];
longint flood_sync_bound;
longint flood_fu_bound;
longint flood_sync_max;
longint flood_fu_max;
longint flood_sync_sum;
longint flood_fu_sum;
int flood_relayed;
int flood_late;
bit flood_gm_on;
longint flood_gm_tolerance;
longint flood_gm_last[NP];
longint flood_gm_first[NP];
longint flood_gm_grid_min[NP];
longint flood_gm_grid_max[NP];
longint flood_gm_spread;
longint flood_gm_min;
longint flood_gm_max;
int flood_gm_syncs[NP];
int flood_gm_off;
bit flood_ann_on[FLOOD_DOMAINS];
longint flood_ann_tolerance;
longint flood_ann_last[NP][FLOOD_DOMAINS];
longint flood_ann_latest[NP][FLOOD_DOMAINS];
longint flood_ann_max[FLOOD_DOMAINS];
int flood_ann_count[NP][FLOOD_DOMAINS];
int flood_ann_off;

function automatic longint flood_abs(longint value);
  return (value < 0) ? -value : value;
endfunction

function automatic int flood_kind_of(logic [3:0] msg_type);
  case (msg_type)
    `ATW_MSG_SYNC: return FLOOD_SYNC;
    `ATW_MSG_FOLLOW_UP: return FLOOD_FU;
    `ATW_MSG_ANNOUNCE: return FLOOD_ANNOUNCE;
    default: return -1;
  endcase
endfunction

// ------------------------------------------------------------------
// Models

// Attach a responding neighbour to every port above 1, port 1 keeps the link partner
task automatic flood_attach(real mean_ns);
  flood_node[1] = partner;
  for (int p = 2; p < NP; p++) begin
    atw_link side;
    atw_node node;
    side = new($sformatf("flood%0d", p));
    side.set_delay(mean_ns, 0.0);
    side.down.to_model = 1;
    node = new($sformatf("neighbour%0d", p), 64'h00_1B_19_FF_FE_00_0F_00 | 64'(p));
    node.rx_wire = side.down;
    node.tx_wire = side.up;
    node.link_mean_ns = mean_ns;
    node.osc.set_freq_ppm((urand() * 2.0 - 1.0) * 90.0);
    inst[0].tx_wire[p] = side.down;
    inst[0].rx_wire[p] = side.up;
    inst[0].link_up[p] = 1;
    inst[0].master_port[p] = 1;
    flood_node[p] = node;
  end
endtask

// Build a message of a worse master, priority 250 against 248 of the instance and 100 of the grandmaster
function automatic atw_msg_t flood_msg(atw_node node, int kind, int d, logic [15:0] seq);
  atw_msg_t msg;
  atw_fine_t origin;
  case (kind)
    FLOOD_SYNC: msg = node.new_msg(`ATW_MSG_SYNC);
    FLOOD_FU: msg = node.new_msg(`ATW_MSG_FOLLOW_UP);
    default: msg = node.new_msg(`ATW_MSG_ANNOUNCE);
  endcase
  msg.domain_num = 8'(d);
  msg.seq = seq;
  if (kind == FLOOD_ANNOUNCE) begin
    msg.log_int = 8'(LOG_ANNOUNCE);
    msg.flags[3] = 1'b1;
    msg.utc_offset = 16'd37;
    msg.prio1 = 8'd250;
    msg.quality = 32'hF8_FE_FFFF;
    msg.prio2 = 8'd250;
    msg.gm_id = node.clock_id;
    msg.steps = 16'd0;
    msg.time_source = 8'hA0;
    msg.trace_len = 1;
    msg.trace[0] = node.clock_id;
  end else begin
    msg.log_int = 8'(LOG_SYNC);
  end
  if (kind == FLOOD_FU) begin
    origin = node.osc.local_fine(now_ns());
    msg.origin = atw_fine_to_wts(origin);
    msg.corr = atw_fine_to_ivl(origin - atw_wts_to_fine(msg.origin));
  end
  return msg;
endfunction

// Send Sync, Follow_Up and Announce in turn, back to back, each triple in the other domain
task automatic flood_sender(int p);
  atw_node node;
  logic [15:0] seq[FLOOD_DOMAINS];
  int n;
  real depart;
  node = flood_node[p];
  foreach (seq[d]) seq[d] = 16'd30000 + 16'(1000 * p);
  n = 0;
  while (flood_on) begin
    int kind;
    int d;
    atw_msg_t msg;
    kind = n % FLOOD_KINDS;
    d = (n / FLOOD_KINDS) % FLOOD_DOMAINS;
    if (kind == FLOOD_SYNC) seq[d]++;

    // Start 1 ps after the wire frees, so a waiting Pdelay frame of the node goes first
    wait_until_ns(node.tx_wire.free_ns - node.tx_wire.delay_ns + 0.001);
    msg = flood_msg(node, kind, d, seq[d]);
    node.send_raw(node.frame_of(msg), 0, 0.0, depart);
    flood_sent[d][kind]++;
    n++;
  end
  flood_senders--;
endtask

// ------------------------------------------------------------------
// Monitors

// Count every good layer-2 frame of PHY RX and keep the push cycles
task automatic flood_rx_monitor(int p);
  atw_beat_t beat;
  atw_bytes_t bytes;
  longint last_cycle;
  bit in_frame;
  last_cycle = -1;
  in_frame = 0;
  forever begin
    @(posedge clk[0]);
    if (inst[0].rx_history[p].size() == 0) continue;
    beat = inst[0].rx_history[p][$];
    if (beat.cycle == last_cycle || !beat.valid) continue;
    last_cycle = beat.cycle;
    if (beat.sof) begin
      bytes.delete();
      in_frame = 1;
    end
    if (!in_frame) continue;
    bytes.push_back(beat.data[15:8]);
    if (!(beat.eof && beat.odd)) bytes.push_back(beat.data[7:0]);
    if (beat.eof) begin
      in_frame = 0;
      flood_last_rx_cycle = beat.cycle;
      flood_rx_frame(p, bytes, beat.err, beat.cycle + 2);
    end
  end
endtask

function automatic void flood_rx_frame(int p, atw_bytes_t bytes, bit err, longint push);
  atw_parsed_t parsed;
  atw_msg_t msg;
  int kind;
  int d;
  if (atw_rx_check(bytes, err, flood_rx_cfg) != ATW_RX_OK) return;
  parsed = atw_parse(bytes);
  if (parsed.encap != ATW_ENC_L2) return;
  msg = parsed.msg;
  kind = flood_kind_of(msg.msg_type);
  d = int'(msg.domain_num);
  if (msg.msg_type == `ATW_MSG_SIGNALING) flood_rx_other++;
  if (kind < 0) return;
  if (d >= FLOOD_DOMAINS) begin
    flood_rx_other++;
    return;
  end
  flood_rx[d][kind]++;
  if (kind != FLOOD_ANNOUNCE) flood_push[p].push_back(push);
  if (p != 0 || d != 0) return;

  // Record the grandmaster pairs of the slave port
  case (kind)
    FLOOD_SYNC: begin
      flood_up_sync[msg.seq] = push;
      flood_last_sync_push = push;
    end
    FLOOD_FU: begin
      if (flood_up_sync.exists(msg.seq)) begin
        flood_upstream[atw_wts_to_fine(msg.origin)] = '{flood_up_sync[msg.seq], push, 0, flood_relay_on};
        flood_up_sync.delete(msg.seq);
      end
    end
    default: flood_last_announce_push = push;
  endcase
endfunction

// Measure the relay, the grandmaster Syncs and the Announces of one master port
task automatic flood_tx_monitor(int p);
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
    if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2 || parsed.msg.domain_num >= FLOOD_DOMAINS) continue;
    case (parsed.msg.msg_type)
      `ATW_MSG_SYNC: begin
        if (parsed.msg.domain_num == 0) flood_tx_sync[p][parsed.msg.seq] = cycle;
        else flood_gm_sync(p, cycle);
      end
      `ATW_MSG_FOLLOW_UP: if (parsed.msg.domain_num == 0) flood_relayed_fu(p, parsed.msg, cycle);
      `ATW_MSG_ANNOUNCE: flood_announce(p, int'(parsed.msg.domain_num), cycle);
      default: ;
    endcase
  end
endtask

function automatic void flood_relayed_fu(int p, atw_msg_t msg, longint cycle);
  atw_fine_t origin;
  flood_upstream_t up;
  longint sync_sof;
  longint sync_latency;
  longint fu_latency;
  origin = atw_wts_to_fine(msg.origin);

  // Leave Follow_Ups without a Sync or an upstream pair to the relay check of the instance
  if (!flood_tx_sync[p].exists(msg.seq)) return;
  sync_sof = flood_tx_sync[p][msg.seq];
  flood_tx_sync[p].delete(msg.seq);
  if (!flood_upstream.exists(origin)) return;
  up = flood_upstream[origin];
  up.relayed |= 1 << p;
  flood_upstream[origin] = up;
  if (!up.checked) return;

  sync_latency = sync_sof - up.sync_push;
  fu_latency = cycle - ((up.fu_push > sync_sof) ? up.fu_push : sync_sof);
  flood_relayed++;
  flood_sync_sum += sync_latency;
  flood_fu_sum += fu_latency;
  if (sync_latency > flood_sync_max) flood_sync_max = sync_latency;
  if (fu_latency > flood_fu_max) flood_fu_max = fu_latency;
  if (sync_latency > flood_sync_bound || sync_latency < 0 || fu_latency > flood_fu_bound) begin
    flood_late++;
    inst[0].error($sformatf("port %0d relayed Sync %0d cycles after the upstream Sync (bound %0d), Follow_Up %0d cycles (bound %0d)",
                            p, sync_latency, flood_sync_bound, fu_latency, flood_fu_bound));
  end
endfunction

// Grandmaster Syncs lie on a fixed grid of SYNC_INTERVAL, each at most the
// grid wait and the egress wait behind its deadline, so the offsets from the
// grid of the first one seen must stay within that band less the shortest egress
function automatic void flood_gm_sync(int p, longint cycle);
  longint gap;
  longint offset;
  if (flood_gm_on && flood_gm_last[p] >= 0) begin
    gap = cycle - flood_gm_last[p];
    if (gap < flood_gm_min) flood_gm_min = gap;
    if (gap > flood_gm_max) flood_gm_max = gap;
    offset = (cycle - flood_gm_first[p] + SYNC_CYCLES / 2) % SYNC_CYCLES - SYNC_CYCLES / 2;
    if (offset < flood_gm_grid_min[p]) flood_gm_grid_min[p] = offset;
    if (offset > flood_gm_grid_max[p]) flood_gm_grid_max[p] = offset;
    if (flood_gm_grid_max[p] - flood_gm_grid_min[p] > flood_gm_spread) flood_gm_spread = flood_gm_grid_max[p] - flood_gm_grid_min[p];
    if (flood_gm_grid_max[p] - flood_gm_grid_min[p] > flood_gm_tolerance) begin
      flood_gm_off++;
      inst[0].error($sformatf("port %0d grandmaster Sync of domain 1 %0d cycles after the last, %0d to %0d cycles off the grid (band %0d)",
                              p, gap, flood_gm_grid_min[p], flood_gm_grid_max[p], flood_gm_tolerance));
    end
  end
  if (flood_gm_on && flood_gm_last[p] < 0) begin
    flood_gm_first[p] = cycle;
    flood_gm_grid_min[p] = 0;
    flood_gm_grid_max[p] = 0;
  end
  if (flood_gm_on) flood_gm_syncs[p]++;
  flood_gm_last[p] = flood_gm_on ? cycle : -1;
endfunction

function automatic void flood_announce(int p, int d, longint cycle);
  longint gap;
  flood_ann_latest[p][d] = cycle;
  if (flood_ann_on[d] && flood_ann_last[p][d] >= 0) begin
    gap = cycle - flood_ann_last[p][d];
    if (gap > flood_ann_max[d]) flood_ann_max[d] = gap;
    if (flood_abs(gap - ANNOUNCE_CYCLES) > flood_ann_tolerance) begin
      flood_ann_off++;
      inst[0].error($sformatf("port %0d Announce of domain %0d %0d cycles after the last, interval %0d +/- %0d",
                              p, d, gap, ANNOUNCE_CYCLES, flood_ann_tolerance));
    end
  end
  if (flood_ann_on[d]) flood_ann_count[p][d]++;
  flood_ann_last[p][d] = flood_ann_on[d] ? cycle : -1;
endfunction

// Wait for the irq pin, returning the cycle it was first seen high or -1
task automatic flood_wait_irq(longint limit, output longint rise);
  rise = -1;
  for (longint n = 0; n < limit; n++) begin
    @(negedge clk[0]);
    if (inst[0].vif.irq === 1'b1) begin
      rise = inst[0].cycle;
      return;
    end
  end
endtask

// ------------------------------------------------------------------
// Steps

// Make port 0 the slave of domain 0, domain 1 grandmaster and every other port master in both
task automatic flood_configure();
  logic [31:0] role;
  role = 0;
  for (int p = 1; p < NP; p++) role |= ROLE_MASTER << (2 * p);
  for (int p = 2; p < NP; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)});
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  apb_write(0, PORT_ROLE(0), role | ROLE_SLAVE);
  apb_write(0, PD_TIMEOUT, 10000);
  apb_write(0, PD_INTERVAL, 20000);

  apb_write(0, SYNC_INTERVAL(1), SYNC_CYCLES);
  apb_write(0, SYNC_LOG_INTERVAL(1), 32'(8'(LOG_SYNC)));
  apb_write(0, SYNC_RECEIPT_TIMEOUT(1), 3 * SYNC_CYCLES);
  apb_write(0, ANN_INTERVAL(1), ANNOUNCE_CYCLES);
  apb_write(0, ANN_LOG_INTERVAL(1), 32'(8'(LOG_ANNOUNCE)));
  apb_write(0, ANN_RECEIPT_TIMEOUT(1), 3 * ANNOUNCE_CYCLES);
  apb_write(0, PORT_ROLE(1), role);
  apb_write(0, DOM_CFG(1), dom_cfg_value(1, 1));
  apb_write(0, BMCA_CFG(1), 32'h1);
  apb_expect(0, PORT_ROLE(0), role | ROLE_SLAVE, "PORT_ROLE(0)");
  apb_expect(0, PORT_ROLE(1), role, "PORT_ROLE(1)");
endtask

task automatic flood_read_counters(output longint sync_taken[FLOOD_DOMAINS][FLOOD_KINDS],
                                   output longint drops[NP][2], output longint trace_drops[NP]);
  logic [31:0] value;
  for (int d = 0; d < FLOOD_DOMAINS; d++) begin
    apb_read(0, SYNC_RX_SYNC(d), value);
    sync_taken[d][FLOOD_SYNC] = value;
    apb_read(0, SYNC_RX_FU(d), value);
    sync_taken[d][FLOOD_FU] = value;
    apb_read(0, BMCA_REG(d, 'h60), value);
    sync_taken[d][FLOOD_ANNOUNCE] = value;
    apb_read(0, BMCA_REG(d, 'h78), value);
    sync_taken[d][FLOOD_ANNOUNCE] += value;
  end
  for (int p = 0; p < NP; p++) begin
    apb_read(0, PORT_RX(p, 'h30), value);
    drops[p][0] = value;
    apb_read(0, PORT_RX(p, 'h34), value);
    drops[p][1] = value;
    apb_read(0, PORT_RX(p, 'h38), value);
    trace_drops[p] = value;
  end
endtask

task automatic flood_progress(string phase, int interval);
  longint sent;
  sent = 0;
  foreach (flood_sent[d, k]) sent += flood_sent[d][k];
  $display("service_flood: %s, interval %0d, %0d flood frames, %0d relayed pairs measured (max Sync %0d, Follow_Up %0d cycles), grandmaster Syncs on port 1 %0d (interval %0d to %0d), Announces on port 1 %0d/%0d",
           phase, interval, sent, flood_relayed, flood_sync_max, flood_fu_max, flood_gm_syncs[1 % NP],
           (flood_gm_min == 64'h7FFF_FFFF_FFFF_FFFF) ? 0 : flood_gm_min, flood_gm_max,
           flood_ann_count[1 % NP][0], flood_ann_count[1 % NP][1]);
endtask

// Check that every upstream pair of the window was relayed on every master port
task automatic flood_check_relay();
  int pairs;
  int missing;
  int all_ports;
  all_ports = 0;
  for (int p = 1; p < NP; p++) all_ports |= 1 << p;
  pairs = 0;
  missing = 0;
  foreach (flood_upstream[origin]) begin
    if (!flood_upstream[origin].checked) continue;
    pairs++;
    if (flood_upstream[origin].relayed != all_ports) begin
      missing++;
      if (missing <= 5) inst[0].error($sformatf("upstream Sync at push cycle %0d relayed on port mask %b of %b",
                                                flood_upstream[origin].sync_push, flood_upstream[origin].relayed, all_ports));
    end
  end
  $display("service_flood: %0d upstream pairs in the window, %0d relayed on every master port, %0d not",
           pairs, pairs - missing, missing);
  $display("service_flood: relay latency over %0d relayed pairs, Sync mean %0d max %0d cycles (bound %0d), Follow_Up mean %0d max %0d cycles (bound %0d)",
           flood_relayed, (flood_relayed > 0) ? flood_sync_sum / flood_relayed : 0, flood_sync_max, flood_sync_bound,
           (flood_relayed > 0) ? flood_fu_sum / flood_relayed : 0, flood_fu_max, flood_fu_bound);
  if (pairs < FLOOD_GM_INTERVALS) inst[0].error($sformatf("only %0d upstream pairs in the window", pairs));
  if (flood_relayed < pairs * flood_masters) inst[0].error($sformatf("%0d relayed pairs measured, expected %0d", flood_relayed, pairs * flood_masters));
endtask

task automatic test_service_flood();
  longint taken_before[FLOOD_DOMAINS][FLOOD_KINDS];
  longint taken_after[FLOOD_DOMAINS][FLOOD_KINDS];
  longint drops_before[NP][2];
  longint drops_after[NP][2];
  longint trace_before[NP];
  longint trace_after[NP];
  longint expected[FLOOD_DOMAINS][FLOOD_KINDS];
  longint sync_egress;
  longint fu_egress;
  longint ann_egress;
  longint window_start;
  longint gm_window;
  longint ann_window[FLOOD_DOMAINS];
  longint stop_cycle;
  longint sync_timeout_rise;
  longint ann_timeout_rise;
  longint early;
  longint late;
  longint ann_late;
  longint sync_drops;
  longint ann_drops;
  logic [31:0] value;
  logic [31:0] timeouts_before;
  logic [31:0] ann_timeouts_before;
  logic [31:0] pairing_before[FLOOD_DOMAINS][2];
  logic [31:0] status;
  bit ready;
  start_watchdog(1_600_000);
  hops = 1;
  build_line(1, 100.0);
  flood_attach(100.0);
  set_oscillator(gm.osc, 50.0, 0.0);
  set_oscillator(partner.osc, 90.0, 0.0);
  set_oscillator(inst[0].osc, 90.0, 0.0);
  inst[0].gm_domain_index[8'd1] = 1;
  flood_masters = NP - 1;
  flood_on = 0;
  flood_senders = 0;
  flood_relay_on = 0;
  flood_gm_on = 0;
  flood_rx_other = 0;
  flood_last_rx_cycle = 0;
  flood_last_sync_push = -1;
  flood_last_announce_push = -1;
  flood_relayed = 0;
  flood_late = 0;
  flood_sync_max = 0;
  flood_fu_max = 0;
  flood_sync_sum = 0;
  flood_fu_sum = 0;
  flood_gm_min = 64'h7FFF_FFFF_FFFF_FFFF;
  flood_gm_max = 0;
  flood_gm_spread = 0;
  flood_gm_off = 0;
  flood_ann_off = 0;
  foreach (flood_sent[d, k]) begin
    flood_sent[d][k] = 0;
    flood_rx[d][k] = 0;
  end
  for (int p = 0; p < NP; p++) begin
    flood_gm_last[p] = -1;
    flood_gm_syncs[p] = 0;
    for (int d = 0; d < FLOOD_DOMAINS; d++) begin
      flood_ann_last[p][d] = -1;
      flood_ann_latest[p][d] = -1;
      flood_ann_count[p][d] = 0;
    end
  end
  for (int d = 0; d < FLOOD_DOMAINS; d++) begin
    flood_ann_on[d] = 0;
    flood_ann_max[d] = 0;
  end
  flood_rx_cfg = atw_rx_cfg_default();
  flood_rx_cfg.num_domains = ND;
  for (int d = 0; d < FLOOD_DOMAINS && d < ND; d++) flood_rx_cfg.enable[d] = 1;

  // Derive the limits from the service bounds
  sync_egress = atw_egress_wait(atw_frames_ahead(`ATW_MSG_SYNC, ND), FLOOD_LONGEST_BYTES, NP);
  fu_egress = atw_egress_wait(atw_frames_ahead(`ATW_MSG_FOLLOW_UP, ND), FLOOD_LONGEST_BYTES, NP) +
              atw_record_commit(ATW_SYNC_FRAME_BYTES);
  ann_egress = atw_egress_wait(atw_frames_ahead(`ATW_MSG_ANNOUNCE, ND), FLOOD_LONGEST_BYTES, NP);
  flood_sync_bound = atw_relay_sync_bound(NP, ND, sync_egress);
  flood_fu_bound = atw_relay_fu_bound(NP, ND, fu_egress);
  flood_gm_tolerance = atw_gm_grid_wait(NP, ND, FLOOD_GM_DOMAIN) + sync_egress - atw_egress_least(NP);
  flood_ann_tolerance = atw_announce_queue_wait(NP, ND) + ann_egress;
  $display("service_flood: %0d ports, %0d domains, J %0d, work source %0d, descriptor %0d, relay entry %0d cycles",
           NP, ND, atw_sync_job(NP), atw_sync_source_wait(NP), atw_sync_pop_wait(NP), atw_sync_entry_wait(NP, ND));
  $display("service_flood: bounds relayed Sync %0d, relayed Follow_Up %0d, grandmaster Sync grid of %0d with a band of %0d, Announce interval %0d +/- %0d cycles",
           flood_sync_bound, flood_fu_bound, SYNC_CYCLES, flood_gm_tolerance, ANNOUNCE_CYCLES, flood_ann_tolerance);
  if (NP < 2 || ND < FLOOD_DOMAINS) inst[0].error($sformatf("service_flood needs two ports and two domains, the build has %0d and %0d", NP, ND));

  // Configure and start the models
  power_up(1);
  configure(0);
  flood_configure();
  for (int p = 0; p < NP; p++) begin
    automatic int port = p;
    fork
      flood_rx_monitor(port);
      if (port > 0) flood_tx_monitor(port);
    join_none
  end
  flood_read_counters(taken_before, drops_before, trace_before);
  gm.run();
  for (int p = 1; p < NP; p++) flood_node[p].run();

  // Wait until every port is asCapable
  ready = 0;
  for (int n = 0; n < 40 && !ready; n++) begin
    wait_ns(100_000.0);
    ready = 1;
    for (int p = 0; p < NP; p++) begin
      apb_read(0, PD_STATUS(p), status);
      if (!status[0]) ready = 0;
    end
  end
  $display("service_flood: every port asCapable %0d after %0.2f ms", ready, now_ns() / 1.0e6);
  if (!ready) begin
    inst[0].error("not every port became asCapable");
    finish(1);
  end
  wait_ns(2.0 * ANNOUNCE_NS);

  // Measure the relay without the flood
  flood_relay_on = 1;
  wait_ns(real'(FLOOD_PRE_INTERVALS) * SYNC_NS);
  flood_progress("no flood", FLOOD_PRE_INTERVALS);

  // Flood every master port while the grandmaster runs
  apb_read(0, SYNC_RECEIPT_TIMEOUTS(0), timeouts_before);
  apb_read(0, BMCA_REG(0, 'h70), ann_timeouts_before);
  for (int d = 0; d < FLOOD_DOMAINS; d++) begin
    apb_read(0, SYNC_DISCARD_STALE(d), pairing_before[d][0]);
    apb_read(0, SYNC_FU_NO_MATCH(d), pairing_before[d][1]);
  end
  apb_write(0, IRQ_STATUS, 32'h0000_0402);
  window_start = inst[0].cycle;
  flood_gm_on = 1;
  flood_ann_on[0] = 1;
  flood_ann_on[1] = 1;
  flood_on = 1;
  for (int p = 1; p < NP; p++) begin
    automatic int port = p;
    flood_senders++;
    fork
      flood_sender(port);
    join_none
  end
  $display("service_flood: flood of Sync, Follow_Up and Announce on ports 1 to %0d", NP - 1);
  for (int n = 10; n <= FLOOD_GM_INTERVALS; n += 10) begin
    wait_ns(10.0 * SYNC_NS);
    flood_progress("flood", n);
  end

  // Stop the grandmaster and check that nothing timed out while it ran
  gm.enabled = 0;
  flood_relay_on = 0;
  flood_ann_on[0] = 0;
  ann_window[0] = inst[0].cycle - window_start;
  stop_cycle = inst[0].cycle;
  apb_read(0, IRQ_STATUS, value);
  apb_read(0, SYNC_RECEIPT_TIMEOUTS(0), status);
  $display("service_flood: grandmaster stopped, IRQ_STATUS %h, RECEIPT_TIMEOUT +%0d during the flood", value,
           status - timeouts_before);
  if (value[1] || value[10] || status != timeouts_before) inst[0].error("a receipt timeout fired while the grandmaster was sending");

  // Check that the flood on the master ports changed no recorded information
  apb_read(0, GM_INFO(0), value);
  if (value[0] !== 1'b1 || value[3:1] != 0 || value[15:8] != gm.prio1) inst[0].error($sformatf("domain 0 GM_INFO %h after the flood, the grandmaster is on port 0", value));
  apb_expect(0, BMCA_REG(0, 'h38), gm.clock_id[31:0], "domain 0 GM_ID_LO");
  apb_expect(0, BMCA_REG(0, 'h3C), gm.clock_id[63:32], "domain 0 GM_ID_HI");
  apb_read(0, GM_INFO(1), value);
  if (value[0] !== 1'b0) inst[0].error($sformatf("domain 1 GM_INFO %h, the grandmaster domain recorded a flood Announce", value));
  apb_read(0, SYNC_SLAVE_PORT(0), value);
  if (value[2:0] != 0 || value[8] !== 1'b1 || value[10] !== 1'b0) inst[0].error($sformatf("domain 0 SLAVE_PORT %h", value));
  apb_read(0, SYNC_SLAVE_PORT(1), value);
  if (value[8] !== 1'b0 || value[10] !== 1'b1) inst[0].error($sformatf("domain 1 SLAVE_PORT %h", value));
  apb_write(0, IRQ_ENABLE, 32'h0000_0002);

  // Wait for the Sync receipt timeout
  flood_wait_irq(6 * SYNC_CYCLES, sync_timeout_rise);
  early = flood_last_sync_push + 3 * SYNC_CYCLES;
  late = flood_last_sync_push + 3 * SYNC_CYCLES + atw_receipt_timeout_late(NP) + FLOOD_IRQ_CYCLES;
  $display("service_flood: Sync receipt timeout at cycle %0d, last Sync pushed at %0d, window %0d to %0d (+%0d to +%0d)",
           sync_timeout_rise, flood_last_sync_push, early, late, early - flood_last_sync_push, late - flood_last_sync_push);
  if (sync_timeout_rise < early || sync_timeout_rise > late) inst[0].error("Sync receipt timeout outside its window");
  apb_read(0, IRQ_STATUS, value);
  if (!value[1]) inst[0].error($sformatf("IRQ_STATUS %h without bit 1 after the Sync receipt timeout", value));
  apb_expect(0, SYNC_RECEIPT_TIMEOUTS(0), timeouts_before + 1, "RECEIPT_TIMEOUT");
  apb_read(0, SYNC_SLAVE_PORT(0), value);
  if (!value[9]) inst[0].error($sformatf("SLAVE_PORT %h without PTSF-lossSync", value));
  apb_read(0, GM_INFO(0), value);
  if (value[0]) inst[0].error($sformatf("GM_INFO %h, the grandmaster information is not aged by PTSF-lossSync", value));

  // Wait for the Announce receipt timeout
  apb_read(0, IRQ_STATUS, value);
  if (value[10]) inst[0].error("Announce receipt timeout together with the Sync receipt timeout");
  apb_write(0, IRQ_ENABLE, 32'h0000_0400);
  flood_wait_irq(4 * ANNOUNCE_CYCLES, ann_timeout_rise);
  early = flood_last_announce_push + 3 * ANNOUNCE_CYCLES;
  ann_late = flood_last_announce_push + 3 * ANNOUNCE_CYCLES + atw_announce_timeout_late(NP, ND) + FLOOD_IRQ_CYCLES;
  $display("service_flood: Announce receipt timeout at cycle %0d, last Announce pushed at %0d, window %0d to %0d (+%0d to +%0d)",
           ann_timeout_rise, flood_last_announce_push, early, ann_late, early - flood_last_announce_push,
           ann_late - flood_last_announce_push);
  if (ann_timeout_rise < early || ann_timeout_rise > ann_late) inst[0].error("Announce receipt timeout outside its window");
  apb_expect(0, BMCA_REG(0, 'h70), ann_timeouts_before + 1, "ANN_TIMEOUT");
  apb_write(0, IRQ_ENABLE, 32'h0);

  // Stop the flood and let every queue drain
  wait_ns(2.0 * SYNC_NS);
  gm_window = inst[0].cycle - window_start;
  ann_window[1] = gm_window;
  flood_gm_on = 0;
  flood_ann_on[1] = 0;
  flood_on = 0;
  wait (flood_senders == 0);
  while (inst[0].cycle - flood_last_rx_cycle < atw_sync_pop_wait(NP) + 64) wait_cycles(0, 64);
  flood_progress("after the flood", int'(gm_window / SYNC_CYCLES));
  flood_read_counters(taken_after, drops_after, trace_after);

  // Compare the counters with the frames the models sent
  for (int d = 0; d < FLOOD_DOMAINS; d++) begin
    for (int k = 0; k < FLOOD_KINDS; k++) expected[d][k] = flood_sent[d][k];
  end
  expected[0][FLOOD_SYNC] += gm.syncs_sent;
  expected[0][FLOOD_FU] += gm.syncs_sent;
  expected[0][FLOOD_ANNOUNCE] += gm.announce_seq;
  sync_drops = 0;
  ann_drops = 0;
  for (int p = 0; p < NP; p++) begin
    longint allowed;
    sync_drops += drops_after[p][0] - drops_before[p][0];
    ann_drops += drops_after[p][1] - drops_before[p][1];
    allowed = atw_class_drop_bound(flood_push[p], `ATW_CLASS_FIFO_DEPTH, atw_class_pop_bound(`ATW_CLASS_SYNC, NP));
    $display("service_flood: port %0d, %0d sync-class frames, RX_DROP_SYNC +%0d (bound allows %0d), RX_DROP_ANNOUNCE +%0d, RX_TRACE_DROP +%0d",
             p, flood_push[p].size(), drops_after[p][0] - drops_before[p][0], allowed,
             drops_after[p][1] - drops_before[p][1], trace_after[p] - trace_before[p]);
    if (drops_after[p][0] - drops_before[p][0] > allowed) inst[0].error($sformatf("port %0d dropped more sync descriptors than the bound allows", p));
  end
  for (int d = 0; d < FLOOD_DOMAINS; d++) begin
    string name[FLOOD_KINDS] = '{"RX_SYNC", "RX_FU", "RX_ANNOUNCE + RX_SIGNALING"};
    for (int k = 0; k < FLOOD_KINDS; k++) begin
      longint moved;
      longint class_drops;
      moved = taken_after[d][k] - taken_before[d][k];
      class_drops = (k == FLOOD_ANNOUNCE) ? ann_drops : sync_drops;
      $display("service_flood: domain %0d %s +%0d, sent %0d (%0d by the flood), seen on PHY RX %0d", d, name[k], moved,
               expected[d][k], flood_sent[d][k], flood_rx[d][k]);
      if (flood_rx[d][k] != expected[d][k]) inst[0].error($sformatf("domain %0d: the models sent %0d frames of kind %0d and PHY RX carried %0d",
                                                                    d, expected[d][k], k, flood_rx[d][k]));
      if (moved > expected[d][k] || moved < expected[d][k] - class_drops) begin
        inst[0].error($sformatf("domain %0d %s moved by %0d for %0d sent and %0d dropped", d, name[k], moved, expected[d][k], class_drops));
      end
    end
  end
  if (flood_rx_other != 0) inst[0].error($sformatf("%0d unexpected Signaling or other-domain frames on PHY RX", flood_rx_other));

  // Check that the master ports ignored the flood beyond the receive counters
  for (int d = 0; d < FLOOD_DOMAINS; d++) begin
    apb_expect(0, SYNC_DISCARD_STALE(d), pairing_before[d][0], $sformatf("domain %0d DISCARD_STALE", d));
    apb_expect(0, SYNC_FU_NO_MATCH(d), pairing_before[d][1], $sformatf("domain %0d FU_NO_MATCH", d));
    for (int k = 0; k < 3; k++) apb_expect(0, BMCA_REG(d, 'h64 + 4 * k), 0, $sformatf("domain %0d DISCARD counter %0d", d, k));
  end
  begin
    longint all_sync;
    longint all_ann;
    all_sync = 0;
    all_ann = 0;
    for (int d = 0; d < FLOOD_DOMAINS; d++) begin
      all_sync += taken_after[d][FLOOD_SYNC] - taken_before[d][FLOOD_SYNC] + taken_after[d][FLOOD_FU] - taken_before[d][FLOOD_FU];
      all_sync -= expected[d][FLOOD_SYNC] + expected[d][FLOOD_FU];
      all_ann += taken_after[d][FLOOD_ANNOUNCE] - taken_before[d][FLOOD_ANNOUNCE] - expected[d][FLOOD_ANNOUNCE];
    end
    $display("service_flood: sync class taken plus dropped less sent %0d, announce class %0d", all_sync + sync_drops, all_ann + ann_drops);
    if (all_sync + sync_drops != 0 || all_ann + ann_drops != 0) inst[0].error("a descriptor is neither counted nor dropped");
  end
  apb_read(0, IRQ_STATUS, value);
  if (value[9] != (sync_drops + ann_drops != 0)) inst[0].error($sformatf("IRQ bit 9 is %0d with %0d drops", value[9], sync_drops + ann_drops));

  // Check the relay, the grandmaster Syncs and the Announces
  flood_check_relay();
  for (int p = 1; p < NP; p++) begin
    longint minimum;
    minimum = (gm_window - flood_gm_tolerance) / SYNC_CYCLES - 1;
    $display("service_flood: port %0d, %0d grandmaster Syncs of domain 1 in %0d cycles (at least %0d), Announces %0d and %0d",
             p, flood_gm_syncs[p], gm_window, minimum, flood_ann_count[p][0], flood_ann_count[p][1]);
    if (flood_gm_syncs[p] < minimum) inst[0].error($sformatf("port %0d sent only %0d grandmaster Syncs", p, flood_gm_syncs[p]));
    for (int d = 0; d < FLOOD_DOMAINS; d++) begin
      minimum = ann_window[d] / (ANNOUNCE_CYCLES + flood_ann_tolerance) - 1;
      if (flood_ann_count[p][d] < minimum) inst[0].error($sformatf("port %0d sent only %0d Announces of domain %0d", p, flood_ann_count[p][d], d));
    end

    // Check that a relay with aged information sends no Announce
    if (flood_ann_latest[p][0] > sync_timeout_rise + flood_ann_tolerance) begin
      inst[0].error($sformatf("port %0d Announce of domain 0 at cycle %0d, after the information was aged at %0d", p,
                              flood_ann_latest[p][0], sync_timeout_rise));
    end
  end
  $display("service_flood: grandmaster Sync interval %0d to %0d cycles, widest spread off the grid %0d cycles (band %0d), %0d off; longest Announce interval %0d and %0d cycles (%0d + %0d), %0d off",
           flood_gm_min, flood_gm_max, flood_gm_spread, flood_gm_tolerance, flood_gm_off, flood_ann_max[0], flood_ann_max[1],
           ANNOUNCE_CYCLES, flood_ann_tolerance, flood_ann_off);
  $display("service_flood: %0d relayed Follow_Ups checked by the relay model, %0d grandmaster Follow_Ups checked", inst[0].relay_checked,
           inst[0].gm_fu_checked);
  if (inst[0].gm_fu_checked < flood_masters * FLOOD_GM_INTERVALS) inst[0].error($sformatf("only %0d grandmaster Follow_Ups checked", inst[0].gm_fu_checked));
  finish(1);
endtask
