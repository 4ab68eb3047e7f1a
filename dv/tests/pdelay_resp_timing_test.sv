// Responder timestamps of held Pdelay_Resp frames

localparam int RT_EXCHANGES = 12;
localparam int RT_SOURCES = 4;
localparam int RT_BINS = 3;
localparam real RT_BIN_US = 1.0;
localparam real RT_RESPONSE_LAG_NS = 200.0;
localparam logic [63:0] RT_CLOCK = 64'h00_1B_19_FF_FE_52_00_00;
localparam real RT_TRUTH_SLACK_NS = 0.1;

atw_link rt_link[NP];
atw_node rt_node[NP];
atw_ivl_t rt_lat[NP][2][2];
bit rt_speed;
bit rt_one_step;
int rt_phase;
int rt_tag;
int rt_requests[NP];
int rt_answers[NP];
int rt_follow_ups[NP];
int rt_one_step_resps[NP];
int rt_failed;
int rt_t2_checked;
int rt_t3_checked;
int rt_transit_sent;
int rt_transit_serial;
int rt_running;

// Every request by its requestingPortIdentity, which is unique per request
typedef struct {
  int port;
  int phase;
  bit speed;
  bit one_step;
  int source;
  real planned_us;
  real turnaround_ns;
  int answers;
  bit done;
} rt_plan_t;
rt_plan_t rt_plan[logic [79:0]];
atw_phy_record rt_rx[logic [79:0]];
atw_phy_record rt_resp[logic [79:0]];
atw_phy_record rt_tx_history[NP][$];

function automatic string rt_source_name(int source);
  case (source)
    0: return "no hold";
    1: return "MAC frame";
    2: return "transit frames";
    default: return "PHY TX stall";
  endcase
endfunction

function automatic string rt_stimulus(logic [79:0] id);
  rt_plan_t plan;
  plan = rt_plan[id];
  return $sformatf("port %0d, %s, %s Pdelay_Resp, request tag %0d, held by %s (planned %0.2f us)", plan.port,
                   plan.speed ? "1 Gb/s" : "100 Mb/s", plan.one_step ? "one-step" : "two-step", id[15:0],
                   rt_source_name(plan.source), plan.planned_us);
endfunction

// Timestamp rules applied to an adapter record
function automatic atw_fine_t rt_ingress(atw_phy_record rec);
  return inst[0].local_at(rec.sof_cycle) - atw_ivl_to_fine(rec.latency) - atw_fine_t'(rec.phase) * PHASE_FINE;
endfunction

function automatic atw_fine_t rt_egress(atw_phy_record rec);
  return inst[0].local_at(rec.sof_cycle) + atw_ivl_to_fine(rec.latency) + atw_fine_t'(rec.phase) * PHASE_FINE;
endfunction

// LocalClock at the true reference plane time of a record
function automatic atw_fine_t rt_truth(atw_phy_record rec);
  return inst[0].local_at(rec.sof_cycle) + ns_to_fine((rec.plane_ns - rec.edge_ns) * 12.5 / rec.period_ns);
endfunction

// Check that a rule value lies within one phase step of the true time
function automatic void rt_check_truth(atw_fine_t rule, atw_fine_t truth, bit ingress, string what);
  real late_ns;
  late_ns = ingress ? fine_to_ns(rule - truth) : fine_to_ns(truth - rule);
  if (late_ns < -RT_TRUTH_SLACK_NS || late_ns > fine_to_ns(PHASE_FINE) + RT_TRUTH_SLACK_NS) begin
    rt_failed++;
    inst[0].error($sformatf("%s: timestamp rule %0.4f ns is %0.4f ns from the true time at the reference plane",
                            what, fine_to_ns(rule % ATW_FINE_PER_SEC), late_ns));
  end
endfunction

// Name the frame whose timestamp a wrong value equals, to tell a wrong frame from a wrong cycle
function automatic string rt_explain(int p, atw_fine_t seen, atw_fine_t expected, bit ingress);
  atw_fine_t diff;
  diff = seen - expected;
  if (ingress) begin
    foreach (rt_rx[id]) begin
      if (rt_ingress(rt_rx[id]) == seen) return $sformatf(", equal to the ingress time of request tag %0d on port %0d",
                                                          id[15:0], rt_plan[id].port);
    end
  end else begin
    for (int k = rt_tx_history[p].size() - 1; k >= 0; k--) begin
      if (rt_egress(rt_tx_history[p][k]) == seen) return $sformatf(", equal to the departure of the PHY TX frame %0d frames earlier on port %0d",
                                                                   rt_tx_history[p].size() - 1 - k, p);
    end
  end
  return $sformatf(", off by %0.5f ns (%0.3f cycles)", fine_to_ns(diff), fine_to_ns(diff) / 12.5);
endfunction

// Compare a carried time with its whole-ns and fraction split of the expected time
function automatic void rt_compare(int p, logic [79:0] id, string what, logic [79:0] origin, atw_ivl_t corr,
                                   logic [79:0] want_origin, atw_ivl_t want_corr, atw_fine_t seen,
                                   atw_fine_t expected, bit ingress);
  if (origin == want_origin && corr == want_corr) return;
  rt_failed++;
  inst[0].error($sformatf("%s: %s carries %0d s %0d ns and correctionField %0d, expected %0d s %0d ns and %0d (2^-16 ns)%s",
                          rt_stimulus(id), what, origin[79:32], origin[31:0], corr, want_origin[79:32],
                          want_origin[31:0], want_corr, rt_explain(p, seen, expected, ingress)));
endfunction

// Ingress records: keep each request of the requesters by its identity
function automatic void rt_rx_record(int p, atw_phy_record rec);
  atw_parsed_t parsed;
  logic [79:0] id;
  if (rec.err || !atw_fcs_ok(rec.data)) return;
  parsed = atw_parse(rec.data);
  if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2 || parsed.msg.msg_type != `ATW_MSG_PDELAY_REQ) return;
  id = parsed.msg.src_id;
  if (id[79:24] != RT_CLOCK[63:8]) return;
  if (!rt_plan.exists(id) || rt_rx.exists(id)) begin
    rt_failed++;
    inst[0].error($sformatf("port %0d PHY RX carried request tag %0d that was not sent once", p, id[15:0]));
    return;
  end
  if (rt_plan[id].port != p) begin
    rt_failed++;
    inst[0].error($sformatf("%s: the request arrived on port %0d", rt_stimulus(id), p));
  end
  rt_rx[id] = rec;
  rt_check_truth(rt_ingress(rec), rt_truth(rec), 1, $sformatf("%s, request ingress", rt_stimulus(id)));
endfunction

// Egress records: Pdelay_Resp, Pdelay_Resp_Follow_Up and transit frames
function automatic void rt_tx_record(int p, atw_phy_record rec);
  atw_parsed_t parsed;
  atw_msg_t msg;
  logic [79:0] id;
  logic [79:0] want_origin;
  atw_ivl_t want_corr;
  atw_fine_t t2;
  atw_fine_t t3;
  atw_fine_t seen;
  atw_parsed_t request;
  rt_tx_history[p].push_back(rec);
  if (rt_tx_history[p].size() > 8) void'(rt_tx_history[p].pop_front());
  if (rec.err) return;
  if (atw_get(rec.data, 6, 6) == TC_SRC_MAC) begin
    tc_check_frame(0, p, rec.data, rec.sof_cycle, rec.phase);
    return;
  end
  parsed = atw_parse(rec.data);
  if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2) return;
  msg = parsed.msg;
  id = msg.req_id;
  if (msg.msg_type != `ATW_MSG_PDELAY_RESP && msg.msg_type != `ATW_MSG_PDELAY_RFU) return;
  if (!rt_plan.exists(id) || !rt_rx.exists(id)) begin
    rt_failed++;
    inst[0].error($sformatf("port %0d messageType %0d for requestingPortIdentity %h, which no request on PHY RX carried",
                            p, msg.msg_type, id));
    return;
  end
  if (rt_plan[id].port != p) begin
    rt_failed++;
    inst[0].error($sformatf("%s: answered on port %0d", rt_stimulus(id), p));
    return;
  end

  // Answer with the sequenceId of the request
  request = atw_parse(rt_rx[id].data);
  if (msg.seq != request.msg.seq) begin
    rt_failed++;
    inst[0].error($sformatf("%s: messageType %0d with sequenceId %0d, the request has %0d", rt_stimulus(id),
                            msg.msg_type, msg.seq, request.msg.seq));
  end
  t2 = rt_ingress(rt_rx[id]);

  // Pdelay_Resp: t2 split into whole ns and fraction, or one-step t3 - t2
  if (msg.msg_type == `ATW_MSG_PDELAY_RESP) begin
    rt_plan[id].answers++;
    rt_plan[id].turnaround_ns = rec.edge_ns - rt_rx[id].eof_ns;
    rt_answers[p]++;
    rt_resp[id] = rec;
    t3 = rt_egress(rec);
    rt_check_truth(t3, rt_truth(rec), 0, $sformatf("%s, Pdelay_Resp departure", rt_stimulus(id)));
    if (rt_plan[id].answers > 1) begin
      rt_failed++;
      inst[0].error($sformatf("%s: answered %0d times", rt_stimulus(id), rt_plan[id].answers));
    end
    if (msg.flags[`ATW_FLAG_TWO_STEP] == rt_plan[id].one_step) begin
      rt_failed++;
      inst[0].error($sformatf("%s: twoStepFlag %0d", rt_stimulus(id), msg.flags[`ATW_FLAG_TWO_STEP]));
      return;
    end
    rt_t2_checked++;
    if (rt_plan[id].one_step) begin
      rt_one_step_resps[p]++;
      rt_t3_checked++;
      atw_onestep_pdelay_resp(t2, t3, want_origin, want_corr);
      seen = atw_wts_to_fine(msg.origin);
      if (msg.origin != want_origin) begin
        rt_compare(p, id, "one-step Pdelay_Resp requestReceiptTimestamp", msg.origin, atw_ivl_t'(msg.corr), want_origin,
                   want_corr, seen, atw_wts_to_fine(want_origin), 1);
      end else begin
        seen = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(atw_ivl_t'(msg.corr));
        rt_compare(p, id, "one-step Pdelay_Resp t2 + correctionField", msg.origin, atw_ivl_t'(msg.corr), want_origin,
                   want_corr, seen, t3, 0);
      end
      rt_plan[id].done = 1;
    end else begin
      atw_onestep_origin(t2, want_origin, want_corr);
      seen = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(atw_ivl_t'(msg.corr));
      rt_compare(p, id, "Pdelay_Resp requestReceiptTimestamp", msg.origin, atw_ivl_t'(msg.corr), want_origin,
                 want_corr, seen, t2, 1);
    end
    return;
  end

  // Pdelay_Resp_Follow_Up: t3 of its own Pdelay_Resp, split the same way
  rt_follow_ups[p]++;
  if (!rt_resp.exists(id) || rt_plan[id].one_step) begin
    rt_failed++;
    inst[0].error($sformatf("%s: Pdelay_Resp_Follow_Up without a two-step Pdelay_Resp before it", rt_stimulus(id)));
    return;
  end
  if (msg.src_id != inst[0].port_identity(p)) begin
    rt_failed++;
    inst[0].error($sformatf("%s: Pdelay_Resp_Follow_Up sourcePortIdentity %h", rt_stimulus(id), msg.src_id));
  end
  t3 = rt_egress(rt_resp[id]);
  atw_onestep_origin(t3, want_origin, want_corr);
  seen = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(atw_ivl_t'(msg.corr));
  rt_t3_checked++;
  rt_compare(p, id, "Pdelay_Resp_Follow_Up responseOriginTimestamp", msg.origin, atw_ivl_t'(msg.corr), want_origin,
             want_corr, seen, t3, 0);
  rt_plan[id].done = 1;
endfunction

// Take the adapter records as they complete
task automatic rt_monitor();
  forever begin
    wait_cycles(0, 1);
    for (int p = 0; p < NP; p++) begin
      while (inst[0].rx_records[p].size() > 0) rt_rx_record(p, inst[0].rx_records[p].pop_front());
      while (inst[0].tx_records[p].size() > 0) rt_tx_record(p, inst[0].tx_records[p].pop_front());
    end
  end
endtask

// Build one transit event message of domainNumber 7
function automatic atw_mac_frame rt_transit_frame(output string label);
  atw_msg_t msg;
  atw_frame_cfg_t cfg;
  atw_mac_frame f;
  atw_encap_e encaps[3] = '{ATW_ENC_L2, ATW_ENC_IPV4, ATW_ENC_IPV6};
  msg = atw_msg_default((rt_transit_serial % 3 == 2) ? `ATW_MSG_DELAY_REQ : `ATW_MSG_SYNC);
  msg.domain_num = 8'd7;
  msg.src_id = {64'h00_1B_19_FF_FE_77_00_02, 16'd5};
  msg.seq = 16'(rt_transit_serial);
  msg.corr = {$urandom, $urandom} >> 8;
  rt_transit_serial++;
  cfg = atw_frame_default(encaps[$urandom_range(2)]);
  cfg.src_mac = TC_SRC_MAC;
  label = $sformatf("transit %s", (cfg.encap == ATW_ENC_L2) ? "layer 2" : "UDP");
  f = new();
  f.data = atw_frame_bytes(msg, cfg);
  f.transit = 1;
  return f;
endfunction

// Queue one transit frame on MAC TX
function automatic void rt_send_transit(int p, atw_mac_frame f, string label);
  atw_tc_frame_t info;
  f.ts = atw_ts_pack(atw_fine_to_ts(inst[0].local_at(inst[0].cycle) - ns_to_fine(real'($urandom_range(20_000, 1_000)))));
  f.in_port = 3'((p + 1) % NP);
  info = atw_tc_classify(f.data, tc_cfg[p]);
  if (info.edit) tc_expect_edited[p]++;
  if (info.edit && info.udp && info.csum != 0) tc_expect_csum[p]++;
  tc_sent[p].push_back(f);
  tc_fcs_bad[p].push_back(0);
  tc_label[p].push_back(label);
  inst[0].mac_send(p, f);
  rt_transit_sent++;
endfunction

// Hold the answer: frames that start before it may leave and end h after it
// could leave, or PHY TX ready low from just before it could leave to h after
task automatic rt_hold(int p, int source, real hold_ns, real leave_ns);
  real byte_ns;
  real lead_ns;
  real start_ns;
  byte_ns = rt_speed ? 8.0 : 80.0;
  case (source)
    1: begin
      int length;
      lead_ns = real'($urandom_range(1000, 300));
      length = int'((lead_ns + hold_ns) / byte_ns) - 20;
      if (length < 64) length = 64;
      if (length > 1518) length = 1518;
      start_ns = leave_ns + hold_ns - real'(length + 20) * byte_ns;
      wait_until_ns(start_ns);
      inst[0].mac_send(p, inst[0].mac_data_frame(p, length, rt_tag));
    end
    2: begin
      real total_ns;
      atw_mac_frame frames[$];
      string labels[$];
      lead_ns = real'($urandom_range(1000, 300));
      total_ns = 0.0;

      // Size the block from the frames themselves, because the layer 2, IPv4
      // and IPv6 forms of an event message take 64, 90 and 110 bytes
      while (total_ns < lead_ns + hold_ns) begin
        string label;
        frames.push_back(rt_transit_frame(label));
        labels.push_back(label);
        total_ns += real'(frames[$].data.size() + 20) * byte_ns;
      end
      start_ns = leave_ns + hold_ns - total_ns;
      wait_until_ns(start_ns);
      foreach (frames[k]) rt_send_transit(p, frames[k], labels[k]);
    end
    3: begin
      wait_until_ns(leave_ns - real'($urandom_range(300, 0)));
      inst[0].tx_stall_pct[p] = 100;
      wait_until_ns(leave_ns + hold_ns);
      inst[0].tx_stall_pct[p] = 30;
      wait_ns(2000.0);
      inst[0].tx_stall_pct[p] = 0;
    end
    default: ;
  endcase
endtask

// Exchanges of one port in the present phase, one at a time
task automatic rt_port_exchanges(int p);
  for (int e = 0; e < RT_EXCHANGES; e++) begin
    atw_msg_t req;
    logic [79:0] id;
    rt_plan_t plan;
    real byte_ns;
    real depart_ns;
    real leave_ns;
    real first_ns;
    real limit_ns;
    real sent_ns;
    int source;
    byte_ns = rt_speed ? 8.0 : 80.0;
    source = (e + p) % RT_SOURCES;
    plan = '{default: 0};
    plan.port = p;
    plan.phase = rt_phase;
    plan.speed = rt_speed;
    plan.one_step = rt_one_step;
    plan.source = source;
    plan.planned_us = (source == 0) ? 0.0 : real'((e / RT_SOURCES + p) % RT_BINS) * RT_BIN_US + urand() * RT_BIN_US;

    // Give every request its own identity and repeat the sequenceIds
    rt_tag++;
    id = {RT_CLOCK + 64'(p), 16'(rt_tag)};
    req = rt_node[p].new_msg(`ATW_MSG_PDELAY_REQ);
    req.src_id = id;
    req.seq = 16'(e % 2);
    rt_plan[id] = plan;
    rt_requests[p]++;

    // Place the request so that the hold can start before the answer could leave
    first_ns = now_ns() + 200.0;
    depart_ns = first_ns + ((source == 1 || source == 2) ? (rt_speed ? 1000.0 : 12_000.0) : 300.0);
    leave_ns = depart_ns + rt_link[p].down.delay_ns + fine_to_ns(atw_ivl_to_fine(inst[0].rx_lat[p])) +
               real'(rt_node[p].frame_of(req).size()) * byte_ns + RT_RESPONSE_LAG_NS;
    begin
      automatic int hold_port = p;
      automatic int hold_source = source;
      automatic real hold_ns = plan.planned_us * 1000.0;
      automatic real hold_leave_ns = leave_ns;
      fork
        rt_hold(hold_port, hold_source, hold_ns, hold_leave_ns);
      join_none
    end
    wait_until_ns(depart_ns);
    rt_node[p].send_raw(rt_node[p].frame_of(req), 0, 0.0, sent_ns);

    // Wait for the answer and its follow-up, then for the port to go idle
    limit_ns = now_ns() + 100_000.0;
    while (!rt_plan[id].done && now_ns() < limit_ns) wait_cycles(0, 8);
    if (!rt_plan[id].done) begin
      rt_failed++;
      inst[0].error($sformatf("%s: no %s within 100 us", rt_stimulus(id),
                              (rt_plan[id].answers == 0) ? "Pdelay_Resp" : "Pdelay_Resp_Follow_Up"));
    end
    wait_ns(3000.0);
    wait_mac_idle(0, p, 200_000.0);
    wait_ns(real'($urandom_range(2000, 500)));
  end
  rt_running--;
endtask

// Read one counter of a port and compare it with the testbench's count
task automatic rt_expect(logic [15:0] addr, int expected, string what);
  logic [31:0] value;
  apb_read(0, addr, value);
  $display("pdelay_resp_timing: %s %0d (expected %0d)", what, value, expected);
  if (value != expected) begin
    rt_failed++;
    inst[0].error($sformatf("%s reads %0d, expected %0d", what, value, expected));
  end
endtask

task automatic test_pdelay_resp_timing();
  real base_ns[2];
  int hits[2][2][RT_SOURCES][RT_BINS];
  int phases;
  start_watchdog(2_000_000);
  rt_tag = 0;
  rt_failed = 0;
  rt_t2_checked = 0;
  rt_t3_checked = 0;
  rt_transit_sent = 0;
  rt_transit_serial = 0;
  tc_checked = 0;
  tc_edited = 0;
  tc_unchanged = 0;
  tc_failed = 0;
  set_oscillator(inst[0].osc, 90.0, 0.0);
  for (int p = 0; p < NP; p++) begin
    rt_link[p] = new($sformatf("rt_link%0d", p));
    rt_link[p].set_delay(real'($urandom_range(500, 50)) + urand(), 0.0);
    rt_node[p] = new($sformatf("requester%0d", p), RT_CLOCK + 64'(p));
    rt_node[p].tx_wire = rt_link[p].down;
    inst[0].rx_wire[p] = rt_link[p].down;
    inst[0].tx_wire[p] = null;
    inst[0].link_up[p] = 1;
    inst[0].master_port[p] = 0;
    tc_cfg[p] = 2'd1;
    tc_expect_edited[p] = 0;
    tc_expect_csum[p] = 0;
    rt_requests[p] = 0;
    rt_answers[p] = 0;
    rt_follow_ups[p] = 0;
    rt_one_step_resps[p] = 0;

    // Latencies in 2^-16 ns, [port][speed][direction], with fractions off the phase grid
    for (int s = 0; s < 2; s++) begin
      for (int d = 0; d < 2; d++) begin
        rt_lat[p][s][d] = atw_ivl_t'($urandom_range(s ? 450 : 900, s ? 150 : 300)) * 65536 + atw_ivl_t'($urandom_range(65535));
      end
    end
  end
  inst[0].transit_src_mac = TC_SRC_MAC;
  inst[0].keep_records = 1;
  rt_speed = 1;
  for (int p = 0; p < NP; p++) begin
    inst[0].rx_lat[p] = rt_lat[p][1][0];
    inst[0].tx_lat[p] = rt_lat[p][1][1];
  end
  power_up(1);

  // Identity, addresses, latencies, MAC frames first at every switch, end-to-end transit edits
  apb_write(0, CLOCK_ID_LO, inst[0].clock_id[31:0]);
  apb_write(0, CLOCK_ID_HI, inst[0].clock_id[63:32]);
  inst[0].clock_id_written = 1;
  for (int p = 0; p < NP; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)});
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
    apb_write(0, PORT_REG(p, RX_LAT_1G), 32'(rt_lat[p][1][0]));
    apb_write(0, PORT_REG(p, TX_LAT_1G), 32'(rt_lat[p][1][1]));
    apb_write(0, PORT_REG(p, RX_LAT_100M), 32'(rt_lat[p][0][0]));
    apb_write(0, PORT_REG(p, TX_LAT_100M), 32'(rt_lat[p][0][1]));
    apb_write(0, PORT_REG(p, 'h208), 0);
    apb_write(0, PORT_REG(p, TC_CFG), 1);
  end
  fork
    rt_monitor();
  join_none

  // Align the LocalClock model on a data frame before the first request
  send_noise(rt_link[0].down, 1, 200);
  wait_ns(30_000.0);

  // Both speeds, two-step then one-step, every port at once
  phases = 0;
  for (int s = 1; s >= 0; s--) begin
    for (int m = 0; m < 2; m++) begin
      rt_speed = s[0];
      rt_one_step = m[0];
      rt_phase = phases++;
      for (int p = 0; p < NP; p++) begin
        inst[0].speed_1g[p] = rt_speed;
        rt_link[p].set_speed(rt_speed);
        inst[0].rx_lat[p] = rt_lat[p][s][0];
        inst[0].tx_lat[p] = rt_lat[p][s][1];
        apb_write(0, PD_PORT_CFG(p), {31'd0, rt_one_step});
      end
      wait_ns(2000.0);
      $display("pdelay_resp_timing: %s, %s Pdelay_Resp on %0d ports from %0.1f us", rt_speed ? "1 Gb/s" : "100 Mb/s",
               rt_one_step ? "one-step" : "two-step", NP, now_ns() / 1000.0);
      // Copy the port into a variable of the loop body before the fork,
      // because a declaration inside the fork shared one port among the
      // processes in Verilator and sent every request into the last port
      rt_running = NP;
      for (int p = 0; p < NP; p++) begin
        automatic int port = p;
        fork
          rt_port_exchanges(port);
        join_none
      end
      wait (rt_running == 0);
      $display("pdelay_resp_timing: %0d t2 and %0d t3 checked so far, %0d failed", rt_t2_checked, rt_t3_checked, rt_failed);
    end
  end
  wait_ns(5000.0);

  // Hold reached by each exchange, from the shortest turnaround of the free ones
  base_ns[0] = 1.0e9;
  base_ns[1] = 1.0e9;
  foreach (rt_plan[id]) begin
    if (rt_plan[id].source == 0 && rt_plan[id].answers > 0 && rt_plan[id].turnaround_ns < base_ns[rt_plan[id].speed]) begin
      base_ns[rt_plan[id].speed] = rt_plan[id].turnaround_ns;
    end
  end
  foreach (hits[s, m, k, b]) hits[s][m][k][b] = 0;
  foreach (rt_plan[id]) begin
    rt_plan_t plan;
    real hold_us;
    int bin;
    plan = rt_plan[id];
    if (plan.answers == 0) continue;
    hold_us = (plan.turnaround_ns - base_ns[plan.speed]) / 1000.0;
    bin = int'($floor(hold_us / RT_BIN_US));
    if (bin < 0) bin = 0;
    if (bin >= RT_BINS) bin = RT_BINS - 1;
    if (hold_us < 3.5) hits[plan.speed][plan.one_step][plan.source][bin]++;
  end
  $display("pdelay_resp_timing: shortest turnaround %0.1f ns at 1 Gb/s and %0.1f ns at 100 Mb/s", base_ns[1], base_ns[0]);
  for (int s = 1; s >= 0; s--) begin
    for (int m = 0; m < 2; m++) begin
      for (int k = 1; k < RT_SOURCES; k++) begin
        $display("pdelay_resp_timing: %s %s, %-14s exchanges held 0-1 / 1-2 / 2-3.5 us: %0d / %0d / %0d",
                 s ? "1 Gb/s  " : "100 Mb/s", m ? "one-step" : "two-step", rt_source_name(k), hits[s][m][k][0],
                 hits[s][m][k][1], hits[s][m][k][2]);
        for (int b = 0; b < RT_BINS; b++) begin
          if (hits[s][m][k][b] == 0) begin
            rt_failed++;
            inst[0].error($sformatf("no %s %s exchange held %0d-%0d us by %s", s ? "1 Gb/s" : "100 Mb/s",
                                    m ? "one-step" : "two-step", b, b + 1, rt_source_name(k)));
          end
        end
      end
    end
  end

  // Counters of every port against the exchanges seen
  for (int p = 0; p < NP; p++) begin
    $display("pdelay_resp_timing: port %0d, %0d requests, %0d Pdelay_Resp (%0d one-step), %0d Pdelay_Resp_Follow_Up",
             p, rt_requests[p], rt_answers[p], rt_one_step_resps[p], rt_follow_ups[p]);
    if (rt_answers[p] != rt_requests[p]) begin
      rt_failed++;
      inst[0].error($sformatf("port %0d answered %0d of %0d requests", p, rt_answers[p], rt_requests[p]));
    end
    rt_expect(PD_PORT(p, 'h24), rt_requests[p], $sformatf("port %0d RX_REQ", p));
    rt_expect(PD_PORT(p, 'h28), rt_answers[p], $sformatf("port %0d TX_RESP", p));
    rt_expect(PD_PORT(p, 'h30), 0, $sformatf("port %0d REC_MISMATCH", p));
    rt_expect(PD_REQ_REPEAT(p), 0, $sformatf("port %0d REQ_REPEAT", p));
    rt_expect(PORT_REG(p, PHASE_LATE), 0, $sformatf("port %0d PHASE_LATE", p));
    rt_expect(PORT_REG(p, 'h144), 0, $sformatf("port %0d REC_DROP", p));
    rt_expect(PORT_REG(p, 'h220), rt_answers[p], $sformatf("port %0d SENT(0)", p));
    rt_expect(PORT_REG(p, 'h22C), rt_follow_ups[p], $sformatf("port %0d SENT(3)", p));
    rt_expect(PORT_REG(p, TC_EDITED), tc_expect_edited[p] + rt_one_step_resps[p], $sformatf("port %0d EDITED", p));
    rt_expect(PORT_REG(p, TC_EDIT_SKIPPED), 0, $sformatf("port %0d EDIT_SKIPPED", p));
    if (tc_sent[p].size() != 0) begin
      rt_failed++;
      inst[0].error($sformatf("%0d transit frames did not leave port %0d", tc_sent[p].size(), p));
    end
  end
  $display("pdelay_resp_timing: %0d requests, t2 checked %0d, t3 checked %0d, %0d transit frames (%0d edited, %0d failed), %0d failed",
           rt_tag, rt_t2_checked, rt_t3_checked, tc_checked, tc_edited, tc_failed, rt_failed);
  if (rt_t2_checked < rt_tag || rt_t3_checked < rt_tag) inst[0].error("not every request was checked");
  if (tc_edited == 0) inst[0].error("no transit frame was edited");
  inst[0].keep_records = 0;
  finish(1);
endtask
