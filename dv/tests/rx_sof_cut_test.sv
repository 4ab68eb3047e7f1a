// PHY RX frames cut by the next sof

localparam int RSC_SYNC_BEATS = 32;
localparam logic [63:0] RSC_CLOCK = 64'h02_00_5E_FF_FE_00_00_C0;
localparam int RSC_RX_COUNTERS = 16;
localparam int RSC_SYNC_TAKE = 1_200;

atw_wire rsc_wire[NP];
atw_rx_cfg_t rsc_cfg;
int rsc_trials;
logic [15:0] rsc_seq;

// Totals the specification gives so far: RX counters per port, Pdelay_Req
// answered per port and Syncs counted by domain 0
int rsc_rx_total[NP][RSC_RX_COUNTERS];
int rsc_req_total[NP];
int rsc_sync_total;

function automatic atw_bytes_t rsc_frame(logic [3:0] msg_type, int p, logic [15:0] seq);
  atw_msg_t msg;
  msg = atw_msg_default(msg_type);
  msg.src_id = {RSC_CLOCK, 16'(p + 1)};
  msg.seq = seq;
  return inst[0].frame_from(msg, 48'h02_00_5E_00_00_C0 | 48'(p));
endfunction

// Put a frame on the adapter of port p, behind what it already holds
function automatic void rsc_push(int p, atw_bytes_t data, int stop_beats, int stop_idle);
  atw_wire_frame f;
  f = new();
  f.data = data;
  f.done = 1;
  f.id = -1;
  f.stop_beats = stop_beats;
  f.stop_idle = stop_idle;
  f.dense = inst[0].speed_1g[p];
  f.depart_ns = now_ns();
  f.arrive_ns = now_ns() - fine_to_ns(atw_ivl_to_fine(inst[0].rx_lat[p]));
  rsc_wire[p].stream.push_back(f);
endfunction

// Add the counts of one frame, with err standing for a cut, to the totals of port p
function automatic void rsc_count(int p, atw_bytes_t data, bit err);
  int deltas[ATW_RX_COUNTERS];
  atw_rx_deltas(atw_rx_check(data, err, rsc_cfg), deltas);
  for (int c = 0; c < ATW_RX_COUNTERS; c++) rsc_rx_total[p][c] += deltas[c];
endfunction

function automatic bit rsc_same(atw_bytes_t a, atw_bytes_t b);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

// Tell whether port p has received its second frame and, for a request,
// sent a Pdelay_Resp since PHY TX record tx_first
function automatic bit rsc_settled(int p, bit is_sync, int rx_first, int tx_first);
  if (inst[0].rx_records[p].size() <= rx_first) return 0;
  if (is_sync) return 1;
  for (int r = tx_first; r < inst[0].tx_records[p].size(); r++) begin
    if (inst[0].frame_type(inst[0].tx_records[p][r].data) == `ATW_MSG_PDELAY_RESP) return 1;
  end
  return 0;
endfunction

// Find the one Pdelay_Resp to the request of port p among the PHY TX records
// from index first, and check its fields against the request's ingress time
function automatic void rsc_check_resp(int p, int first, atw_bytes_t request, atw_phy_record arrival,
                                       string trial);
  atw_msg_t asked;
  atw_msg_t msg;
  atw_fine_t t2;
  atw_fine_t model;
  int found;
  asked = inst[0].frame_msg(request);
  found = 0;
  for (int k = first; k < inst[0].tx_records[p].size(); k++) begin
    if (inst[0].frame_type(inst[0].tx_records[p][k].data) != `ATW_MSG_PDELAY_RESP) continue;
    found++;
    msg = inst[0].frame_msg(inst[0].tx_records[p][k].data);
  end
  if (found != int'(request.size() > 0)) begin
    inst[0].error($sformatf("%s: port %0d sent %0d Pdelay_Resp, expected %0d", trial, p, found,
                            request.size() > 0));
    return;
  end
  if (found == 0) return;
  t2 = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(msg.corr);
  model = inst[0].ingress_ts(p, arrival.sof_cycle, arrival.phase);
  if (msg.seq != asked.seq || msg.req_id != asked.src_id || t2 != model) begin
    inst[0].error($sformatf("%s: port %0d Pdelay_Resp seq %0d requester %h t2 %0.5f ns, expected seq %0d requester %h t2 %0.5f ns",
                            trial, p, msg.seq, msg.req_id, fine_to_ns(t2), asked.seq, asked.src_id,
                            fine_to_ns(model)));
  end
endfunction

// Compare the RX counters of port p with the totals, highest address first
task automatic rsc_check_rx(int p, string trial);
  logic [31:0] value;
  for (int c = RSC_RX_COUNTERS - 1; c >= 0; c--) begin
    int expected;
    expected = (c < ATW_RX_COUNTERS) ? rsc_rx_total[p][c] : 0;
    apb_read(0, PORT_REG(p, 4 * c), value);
    if (int'(value) != expected) begin
      inst[0].error($sformatf("%s: port %0d RX counter at %h reads %0d, expected %0d", trial, p, 4 * c,
                              value, expected));
    end
  end
endtask

// One trial on every port: a Sync of k + 1 beats, idle cycles, then the
// sof of a Pdelay_Req or a Sync that runs to its eof
task automatic rsc_trial(int k, int idle);
  atw_bytes_t cut[NP];
  atw_bytes_t second[NP];
  atw_bytes_t request[NP];
  int tx_first[NP];
  int rx_first[NP];
  int cuts_before[NP];
  bit is_sync[NP];
  logic [31:0] value;
  longint last_eof;
  bit arrived;
  string trial;
  trial = $sformatf("%s k %0d idle %0d", inst[0].speed_1g[0] ? "1 Gb/s" : "100 Mb/s", k, idle);

  // Queue both frames of every port, the cut Sync one sequenceId above the second frame
  for (int p = 0; p < NP; p++) begin
    atw_bytes_t prefix;
    is_sync[p] = ((rsc_trials + p) % 2) == 1;
    cut[p] = rsc_frame(`ATW_MSG_SYNC, p, rsc_seq + 16'd1);
    second[p] = rsc_frame(is_sync[p] ? `ATW_MSG_SYNC : `ATW_MSG_PDELAY_REQ, p, rsc_seq);
    request[p].delete();
    if (!is_sync[p]) request[p] = second[p];
    tx_first[p] = inst[0].tx_records[p].size();
    rx_first[p] = inst[0].rx_records[p].size();
    cuts_before[p] = inst[0].mac_rx_sof_cuts[p];
    rsc_push(p, cut[p], k + 1, idle);
    rsc_push(p, second[p], 0, 0);

    // Count the cut Sync by the bytes that arrived, failing check 1 when it is PTP
    for (int b = 0; b < 2 * (k + 1); b++) prefix.push_back(cut[p][b]);
    rsc_count(p, prefix, 1);
    rsc_count(p, second[p], 0);
    if (is_sync[p]) rsc_sync_total++;
    else rsc_req_total[p]++;
  end
  rsc_seq += 16'd2;
  rsc_trials++;

  // Wait for the second frames and the answers to the requests
  arrived = 0;
  for (int n = 0; n < 4_000 && !arrived; n++) begin
    rel_after_tick(8);
    arrived = 1;
    for (int p = 0; p < NP; p++) if (!rsc_settled(p, is_sync[p], rx_first[p], tx_first[p])) arrived = 0;
  end
  rel_after_tick(40);

  // Check the stream, the answers and the RX counters of every port
  last_eof = 0;
  for (int p = 0; p < NP; p++) begin
    atw_phy_record arrival;
    if (inst[0].rx_records[p].size() != rx_first[p] + 1) begin
      inst[0].error($sformatf("%s: port %0d recorded %0d whole PHY RX frames, expected 1", trial, p,
                              inst[0].rx_records[p].size() - rx_first[p]));
      continue;
    end
    arrival = inst[0].rx_records[p][rx_first[p]];
    if (!rsc_same(arrival.data, second[p])) inst[0].error($sformatf("%s: port %0d recorded another frame", trial, p));
    if (arrival.eof_cycle > last_eof) last_eof = arrival.eof_cycle;
    if (inst[0].mac_rx_sof_cuts[p] - cuts_before[p] != 1) begin
      inst[0].error($sformatf("%s: port %0d MAC RX showed %0d sof cutting a frame, expected 1", trial, p,
                              inst[0].mac_rx_sof_cuts[p] - cuts_before[p]));
    end
    rsc_check_resp(p, tx_first[p], request[p], arrival, trial);
    rsc_check_rx(p, trial);
    apb_read(0, PD_PORT(p, 'h24), value);
    if (int'(value) != rsc_req_total[p]) begin
      inst[0].error($sformatf("%s: port %0d RX_REQ reads %0d, expected %0d", trial, p, value, rsc_req_total[p]));
    end
    apb_read(0, PD_PORT(p, 'h28), value);
    if (int'(value) != rsc_req_total[p]) begin
      inst[0].error($sformatf("%s: port %0d TX_RESP reads %0d, expected %0d", trial, p, value, rsc_req_total[p]));
    end
  end

  // Read the sync counters once every descriptor can have been taken
  while (inst[0].cycle < last_eof + RSC_SYNC_TAKE) rel_after_tick(8);
  apb_read(0, SYNC_RX_SYNC(0), value);
  if (int'(value) != rsc_sync_total) begin
    inst[0].error($sformatf("%s: RX_SYNC of domain 0 reads %0d, expected %0d", trial, value, rsc_sync_total));
  end
  $display("rx_sof_cut: %s, second frames %s, %0d errors so far", trial,
           is_sync[0] ? "Sync on even ports, Pdelay_Req on odd" : "Pdelay_Req on even ports, Sync on odd",
           inst[0].errors);
  rel_trim_records(4);
endtask

task automatic test_rx_sof_cut();
  int idle_cases[6][2] = '{'{0, 1}, '{3, 2}, '{9, 5}, '{17, 6}, '{30, 7}, '{12, 40}};
  int slow_cases[4][2] = '{'{0, 0}, '{8, 12}, '{20, 25}, '{30, 0}};
  start_watchdog(400_000);
  hops = 1;
  rsc_trials = 0;
  rsc_seq = 16'd100;
  rsc_sync_total = 0;
  rsc_cfg = atw_rx_cfg_default();
  rsc_cfg.num_domains = ND;
  rsc_cfg.enable[0] = 1;
  for (int p = 0; p < NP; p++) begin
    rsc_wire[p] = new($sformatf("rx%0d", p));
    inst[0].rx_wire[p] = rsc_wire[p];
    inst[0].link_up[p] = 1;
    rsc_req_total[p] = 0;
    for (int c = 0; c < RSC_RX_COUNTERS; c++) rsc_rx_total[p][c] = 0;
  end
  inst[0].keep_records = 1;
  $display("rx_sof_cut: %0d ports, a %0d-beat Sync cut after 1 to %0d beats by the sof of a Pdelay_Req or a Sync",
           NP, RSC_SYNC_BEATS, RSC_SYNC_BEATS - 1);
  power_up(1);
  apb_expect(0, ID, `ATW_ID_VALUE, "ID");

  // Set the identity and domain 0. No port is asCapable, so every port is
  // disabled in the domain and a Sync only counts in RX_SYNC.
  apb_write(0, CLOCK_ID_LO, inst[0].clock_id[31:0]);
  apb_write(0, CLOCK_ID_HI, inst[0].clock_id[63:32]);
  inst[0].clock_id_written = 1;
  apb_write(0, DOM_CFG(0), dom_cfg_value(1, 0));

  // Align the LocalClock model on a whole frame of every port
  for (int p = 0; p < NP; p++) begin
    atw_bytes_t data;
    data = inst[0].mac_data_frame(p, 64, p).data;
    rsc_push(p, data, 0, 0);
    rsc_count(p, data, 0);
  end
  rel_after_tick(200);

  // Cut after every beat but the eof beat, right before the next sof
  for (int k = 0; k < RSC_SYNC_BEATS - 1; k++) rsc_trial(k, 0);

  // Leave idle cycles before the cutting sof
  foreach (idle_cases[i]) rsc_trial(idle_cases[i][0], idle_cases[i][1]);

  // Repeat a few cuts at 100 Mb/s
  for (int p = 0; p < NP; p++) begin
    inst[0].speed_1g[p] = 0;
    rsc_wire[p].speed_1g = 0;
  end
  rel_after_tick(200);
  foreach (slow_cases[i]) rsc_trial(slow_cases[i][0], slow_cases[i][1]);

  for (int p = 0; p < NP; p++) begin
    $display("rx_sof_cut: port %0d, %0d frames cut by a sof on MAC RX, %0d Pdelay_Req answered, RX_FRAMES %0d RX_PTP %0d RX_GOOD %0d RX_ERR_FCS %0d",
             p, inst[0].mac_rx_sof_cuts[p], rsc_req_total[p], rsc_rx_total[p][0], rsc_rx_total[p][1],
             rsc_rx_total[p][2], rsc_rx_total[p][3]);
  end
  $display("rx_sof_cut: %0d trials, %0d Syncs counted in domain 0", rsc_trials, rsc_sync_total);
  finish(1);
endtask
