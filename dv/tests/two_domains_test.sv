// Egress record pairing with two domains and peer delay

int two_domains_req_count;
logic [15:0] two_domains_req_seq;
real two_domains_req_ns;
real two_domains_interval_ns;
int two_domains_checked[4];
int two_domains_mispaired;
int two_domains_sync_pairs;
int two_domains_pd_pairs;
atw_fine_t two_domains_req_ts[logic [95:0]];
int two_domains_wire_held;

// Collect the next complete PHY TX frame of instance 0 on one port
task automatic review_next_tx(int p, output atw_bytes_t frame, output longint cycle,
                              output int phase, output real edge_ns, output real depart_ns,
                              output atw_fine_t tod[ND], output bit err);
  bit in_frame;
  logic [15:0] data;
  in_frame = 0;
  err = 0;
  frame.delete();
  forever begin
    @(negedge clk[0]);
    #1;
    if (inst[0].vif.phy_tx_valid[p] !== 1'b1 || inst[0].vif.phy_tx_ready[p] !== 1'b1) continue;
    if (inst[0].vif.phy_tx_sof[p]) begin
      in_frame = 1;
      frame.delete();
      cycle = inst[0].cycle;
      phase = inst[0].tx_phase[p];
      edge_ns = inst[0].edge_ns;
      depart_ns = inst[0].tx_frame[p].depart_ns;
      for (int d = 0; d < ND; d++) tod[d] = inst[0].tod_fine(d);
    end
    if (!in_frame) continue;
    data = inst[0].vif.phy_tx_data[16*p+:16];
    frame.push_back(data[15:8]);
    if (!(inst[0].vif.phy_tx_eof[p] && inst[0].vif.phy_tx_odd[p])) frame.push_back(data[7:0]);
    if (inst[0].vif.phy_tx_eof[p]) begin
      err = inst[0].vif.phy_tx_err[p];
      return;
    end
  end
endtask

// Collect the next complete MAC RX frame of instance 0 on one port, with its timestamp
task automatic review_next_rx(int p, output atw_bytes_t frame, output atw_fine_t ts, output bit err);
  bit in_frame;
  logic [15:0] data;
  in_frame = 0;
  err = 0;
  ts = 0;
  frame.delete();
  forever begin
    @(negedge clk[0]);
    #1;
    if (inst[0].vif.mac_rx_valid[p] !== 1'b1) continue;
    if (inst[0].vif.mac_rx_sof[p]) begin
      in_frame = 1;
      frame.delete();
      ts = atw_ts_to_fine(atw_ts_unpack(inst[0].vif.mac_rx_ts[`ATW_TS_W*p+:`ATW_TS_W]));
    end
    if (!in_frame) continue;
    data = inst[0].vif.mac_rx_data[16*p+:16];
    frame.push_back(data[15:8]);
    if (!(inst[0].vif.mac_rx_eof[p] && inst[0].vif.mac_rx_odd[p])) frame.push_back(data[7:0]);
    if (inst[0].vif.mac_rx_eof[p]) begin
      err = inst[0].vif.mac_rx_err[p];
      return;
    end
  end
endtask

// Keep the ingress timestamp of every Pdelay_Req that port 1 receives
task automatic two_domains_rx_monitor();
  atw_bytes_t frame;
  atw_fine_t ts;
  atw_parsed_t parsed;
  bit err;
  forever begin
    review_next_rx(1, frame, ts, err);
    if (err || !atw_fcs_ok(frame)) continue;
    parsed = atw_parse(frame);
    if (parsed.is_ptp && parsed.msg.msg_type == `ATW_MSG_PDELAY_REQ) begin
      two_domains_req_ts[{parsed.msg.src_id, parsed.msg.seq}] = ts;
    end
  end
endtask

// Compare a carried timestamp with the egress rule and the true departure
function automatic bit review_egress_ok(atw_fine_t got, atw_fine_t rule, atw_fine_t truth,
                                        string what);
  atw_fine_t diff_rule;
  atw_fine_t diff_truth;
  diff_rule = got - rule;
  diff_truth = got - truth;
  if (diff_rule < 0) diff_rule = -diff_rule;
  if (diff_truth < 0) diff_truth = -diff_truth;
  if (diff_rule <= 65536 && diff_truth <= PHASE_FINE + 65536) return 1;
  $display("ERROR: %s carries %0.4f ns, egress rule %0.4f ns, true departure %0.4f ns", what,
           fine_to_ns(got % ATW_FINE_PER_SEC), fine_to_ns(rule % ATW_FINE_PER_SEC),
           fine_to_ns(truth % ATW_FINE_PER_SEC));
  return 0;
endfunction

// Check every Follow_Up and Pdelay_Resp_Follow_Up leaving port 1
task automatic two_domains_monitor();
  atw_fine_t sync_rule[int];
  atw_fine_t sync_truth[int];
  real sync_ns[int];
  atw_fine_t resp_rule[logic [95:0]];
  atw_fine_t resp_truth[logic [95:0]];
  real own_req_ns[logic [15:0]];
  atw_bytes_t frame;
  longint cycle;
  int phase;
  real edge_ns;
  real depart_ns;
  atw_fine_t tod[ND];
  atw_fine_t base;
  atw_fine_t rule;
  atw_fine_t truth;
  atw_parsed_t parsed;
  atw_msg_t msg;
  bit err;
  int key;
  atw_fine_t got;
  forever begin
    review_next_tx(1, frame, cycle, phase, edge_ns, depart_ns, tod, err);
    if (err || !atw_fcs_ok(frame)) continue;
    parsed = atw_parse(frame);
    if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2) continue;
    msg = parsed.msg;
    key = 65536 * int'(msg.domain_num) + int'(msg.seq);
    got = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(msg.corr);

    // Domain time for Sync, LocalClock for Pdelay_Resp, at the sof cycle
    base = (msg.msg_type == `ATW_MSG_SYNC && msg.domain_num < ND) ? tod[msg.domain_num] : inst[0].local_at(cycle);
    rule = base + atw_ivl_to_fine(inst[0].tx_lat[1]) + atw_fine_t'(phase) * PHASE_FINE;
    truth = base + ns_to_fine(depart_ns - edge_ns);
    case (msg.msg_type)
      `ATW_MSG_SYNC: begin
        int other;
        sync_rule[key] = rule;
        sync_truth[key] = truth;
        sync_ns[key] = depart_ns;
        other = 65536 * (1 - int'(msg.domain_num)) + int'(msg.seq);
        if (msg.domain_num < 2 && sync_ns.exists(other) && depart_ns - sync_ns[other] < 5000.0) begin
          two_domains_sync_pairs++;
        end
      end
      `ATW_MSG_FOLLOW_UP: begin
        if (msg.domain_num > 1 || !sync_rule.exists(key)) begin
          two_domains_mispaired++;
          $display("ERROR: Follow_Up domain %0d seq %0d without its Sync", msg.domain_num, msg.seq);
        end else begin
          if (!review_egress_ok(got, sync_rule[key], sync_truth[key],
                                $sformatf("Follow_Up domain %0d seq %0d", msg.domain_num, msg.seq))) begin
            two_domains_mispaired++;
          end
          two_domains_checked[msg.domain_num]++;
          sync_rule.delete(key);
          sync_truth.delete(key);
        end
      end
      `ATW_MSG_PDELAY_REQ: begin
        own_req_ns[msg.seq] = depart_ns;
        two_domains_req_seq = msg.seq;
        two_domains_req_ns = depart_ns;
        two_domains_req_count++;
      end
      `ATW_MSG_PDELAY_RESP: begin
        if (!two_domains_req_ts.exists({msg.req_id, msg.seq})) begin
          two_domains_mispaired++;
          $display("ERROR: Pdelay_Resp seq %0d answers no Pdelay_Req received", msg.seq);
        end else if (!review_egress_ok(got, two_domains_req_ts[{msg.req_id, msg.seq}],
                                       two_domains_req_ts[{msg.req_id, msg.seq}],
                                       $sformatf("Pdelay_Resp seq %0d (t2 against the request's MAC RX timestamp)", msg.seq))) begin
          two_domains_mispaired++;
        end

        // The wire model holds a frame that starts within 20 byte times of the previous one,
        // so its arrival no longer follows its departure and the neighbour's delay check is void
        begin
          real held_ns;
          held_ns = inst[0].tx_frame[1].arrive_ns - inst[0].tx_frame[1].depart_ns - link[1].down.delay_ns;
          if (held_ns > 0.01) begin
            two_domains_wire_held++;
            partner.pd_t1.delete(msg.seq);
            $display("two_domains: Pdelay_Resp seq %0d held %0.1f ns on the wire behind the previous frame, not checked by the neighbour",
                     msg.seq, held_ns);
          end
        end
        if (inst[0].local_valid) begin
          resp_rule[{msg.req_id, msg.seq}] = rule;
          resp_truth[{msg.req_id, msg.seq}] = truth;
        end
        if (own_req_ns.exists(msg.seq)) begin
          real gap;
          gap = depart_ns - own_req_ns[msg.seq];
          if (gap < 5000.0 && gap > -5000.0) two_domains_pd_pairs++;
        end
      end
      `ATW_MSG_PDELAY_RFU: begin
        if (!resp_rule.exists({msg.req_id, msg.seq})) begin
          if (inst[0].local_valid) begin
            two_domains_mispaired++;
            $display("ERROR: Pdelay_Resp_Follow_Up seq %0d without its Pdelay_Resp", msg.seq);
          end
        end else begin
          if (!review_egress_ok(got, resp_rule[{msg.req_id, msg.seq}], resp_truth[{msg.req_id, msg.seq}],
                                $sformatf("Pdelay_Resp_Follow_Up seq %0d", msg.seq))) begin
            two_domains_mispaired++;
          end
          two_domains_checked[2]++;
          resp_rule.delete({msg.req_id, msg.seq});
          resp_truth.delete({msg.req_id, msg.seq});
        end
      end
      default: ;
    endcase
  end
endtask

// Send the neighbour's Pdelay_Req with the sequenceId of the next own request, near its time
task automatic two_domains_neighbour();
  real offsets[9] = '{-2000.0, -600.0, -200.0, -50.0, 0.0, 50.0, 200.0, 600.0, 2000.0};
  int seen;
  int n;
  logic [15:0] seq;
  real target;
  real depart;
  atw_msg_t req;
  seen = 0;
  n = 0;
  forever begin
    wait (two_domains_req_count != seen);
    seen = two_domains_req_count;
    seq = two_domains_req_seq + 16'd1;
    target = two_domains_req_ns + two_domains_interval_ns + offsets[n % 9] - link[1].up.delay_ns;
    n++;
    wait_until_ns(target);
    req = partner.new_msg(`ATW_MSG_PDELAY_REQ);
    req.seq = seq;
    partner.send_raw(partner.frame_of(req), 0, 0.0, depart);
    partner.pd_t1[seq] = partner.osc.local_fine(depart);
    partner.pd_resp_count[seq] = 0;
  end
endtask

task automatic test_two_domains();
  int pd_cycles;
  start_watchdog(3_000_000);
  hops = 1;
  build_line(1, 100.0);
  gm.enabled = 0;
  partner.initiate_pdelay = 0;
  inst[0].master_port[1] = 0;
  inst[0].steps_allowed[1] = 1;
  set_oscillator(inst[0].osc, 20.0, 0.0);
  partner.osc.set_freq_ppm(-30.0);
  two_domains_req_count = 0;
  two_domains_mispaired = 0;
  two_domains_sync_pairs = 0;
  two_domains_pd_pairs = 0;
  two_domains_req_ts.delete();
  two_domains_wire_held = 0;
  foreach (two_domains_checked[k]) two_domains_checked[k] = 0;
  power_up(1);
  configure(0);

  // Shorten the peer delay interval
  pd_cycles = 20000;
  two_domains_interval_ns = real'(pd_cycles) * 12.5;
  apb_write(0, PD_TIMEOUT, pd_cycles / 2);
  apb_write(0, PD_INTERVAL, pd_cycles);

  // Set up domains 0 and 1 with port 1 master
  for (int d = 0; d < 2; d++) begin
    apb_write(0, SYNC_INTERVAL(d), SYNC_CYCLES);
    apb_write(0, SYNC_LOG_INTERVAL(d), 32'(8'(LOG_SYNC)));
    apb_write(0, SYNC_RECEIPT_TIMEOUT(d), 3 * SYNC_CYCLES);
    apb_write(0, ANN_INTERVAL(d), ANNOUNCE_CYCLES);
    apb_write(0, ANN_LOG_INTERVAL(d), 32'(8'(LOG_ANNOUNCE)));
    apb_write(0, ANN_RECEIPT_TIMEOUT(d), 3 * ANNOUNCE_CYCLES);
    apb_write(0, PORT_ROLE(d), ROLE_MASTER << 2);
    apb_write(0, DOM_CFG(d), dom_cfg_value(1, d));
  end

  // Load domain 1 near the PTP epoch so a swap between domains is large
  apb_write(0, SET_FRAC(1), 0);
  apb_write(0, SET_NS(1), 123_456_789);
  apb_write(0, SET_SEC_LO(1), PTP_EPOCH_SEC[31:0]);
  apb_write(0, SET_SEC_HI(1), 32'(PTP_EPOCH_SEC[47:32]));
  apb_write(0, CMD(1), CMD_LOAD);

  // Start the neighbour and the egress checks
  partner.run();
  fork
    two_domains_monitor();
    two_domains_rx_monitor();
    two_domains_neighbour();
  join_none

  // Wait for asCapable on port 1
  wait_capable(1, two_domains_interval_ns, "two_domains");

  // Make the instance grandmaster of both domains in back-to-back writes
  apb_write(0, BMCA_CFG(0), 32'h1);
  apb_write(0, BMCA_CFG(1), 32'h1);
  for (int n = 0; n < 6; n++) begin
    wait_ns(1.0e6);
    $display("two_domains: %0.1f ms, Follow_Up %0d/%0d, Pdelay_Resp_Follow_Up %0d checked, equal-seq Sync pairs %0d, Pdelay pairs %0d, mispaired %0d",
             now_ns() / 1.0e6, two_domains_checked[0], two_domains_checked[1], two_domains_checked[2],
             two_domains_sync_pairs, two_domains_pd_pairs, two_domains_mispaired);
  end

  // Check the counts
  if (two_domains_checked[0] < 30 || two_domains_checked[1] < 30) begin
    inst[0].error($sformatf("only %0d and %0d Follow_Ups checked in domains 0 and 1",
                            two_domains_checked[0], two_domains_checked[1]));
  end
  if (two_domains_checked[2] < 15) inst[0].error($sformatf("only %0d Pdelay_Resp_Follow_Ups checked", two_domains_checked[2]));
  if (two_domains_sync_pairs < 20) inst[0].error($sformatf("only %0d Sync pairs with equal sequenceIds", two_domains_sync_pairs));
  if (two_domains_pd_pairs < 10) inst[0].error($sformatf("only %0d own Pdelay_Req and Pdelay_Resp pairs with equal sequenceIds", two_domains_pd_pairs));
  if (two_domains_mispaired != 0) inst[0].error($sformatf("%0d mis-paired egress timestamps", two_domains_mispaired));
  $display("two_domains: neighbour checked %0d responder exchanges, %0d left out for a held frame", partner.pd_checked,
           two_domains_wire_held);
  if (partner.pd_checked < 10) inst[0].error($sformatf("neighbour checked only %0d responder exchanges", partner.pd_checked));
  review_pd_truth(1, partner.osc, link[1].mean_ns, 2.0, "two_domains");
  finish(1);
endtask
