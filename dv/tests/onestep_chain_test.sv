// One-step Sync and Pdelay_Resp along a line of instances

bit onestep_tx[MAX_HOPS][NP];
bit onestep_resp[MAX_HOPS][NP];
bit onestep_gm[MAX_HOPS][ND];
bit onestep_strict;
int onestep_syncs[MAX_HOPS];
int onestep_twostep_syncs[MAX_HOPS];
int onestep_mode_errors[MAX_HOPS];
int onestep_sync_checked[MAX_HOPS];
int onestep_gm_checked[MAX_HOPS];
int onestep_sync_failed[MAX_HOPS];
int onestep_resp_checked[MAX_HOPS];
int onestep_resp_failed[MAX_HOPS];
int onestep_twostep_resps[MAX_HOPS];
atw_fine_t onestep_req_t2[MAX_HOPS][NP][logic [95:0]];
longint onestep_last_sync_cycle[MAX_HOPS];
atw_fine_t onestep_last_sof_tod[MAX_HOPS];
atw_fine_t onestep_last_departure[MAX_HOPS];

function automatic void onestep_clear_counts();
  for (int i = 0; i < MAX_HOPS; i++) begin
    for (int d = 0; d < ND; d++) onestep_gm[i][d] = 0;
    onestep_last_sync_cycle[i] = 0;
    onestep_syncs[i] = 0;
    onestep_twostep_syncs[i] = 0;
    onestep_mode_errors[i] = 0;
    onestep_sync_checked[i] = 0;
    onestep_gm_checked[i] = 0;
    onestep_sync_failed[i] = 0;
    onestep_resp_checked[i] = 0;
    onestep_resp_failed[i] = 0;
    onestep_twostep_resps[i] = 0;
    for (int p = 0; p < NP; p++) begin
      onestep_tx[i][p] = 0;
      onestep_resp[i][p] = 0;
    end
  end
  onestep_strict = 0;
endfunction

// Set oneStepTransmit and oneStepReceive of a port, and its one-step Pdelay_Resp
task automatic onestep_configure(int i, int p, bit transmit, bit receive, bit resp);
  logic [31:0] value;
  onestep_tx[i][p] = transmit;
  onestep_resp[i][p] = resp;
  apb_read(i, SYNC_ONE_STEP_CFG, value);
  value[p] = transmit;
  value[8+p] = receive;
  apb_write(i, SYNC_ONE_STEP_CFG, value);
  apb_expect(i, SYNC_ONE_STEP_CFG, value, "ONE_STEP_CFG");
  apb_write(i, PD_PORT(p, 'h38), {31'd0, resp});
  apb_expect(i, PD_PORT(p, 'h38), {31'd0, resp}, "PORT_CFG of peer delay");
endtask

// Tell a port that its neighbour takes one-step Sync in domains 0 to
// domains - 1: the gPTP-capable TLV, then the message interval request TLV
// with oneStepReceiveCapable (flags bit 2)
task automatic onestep_signal(atw_node node, real interval_ns, int domains);
  atw_msg_t msg;
  real depart;
  bit good;
  forever begin
    for (int d = 0; d < domains; d++) begin
      msg = node.new_msg(`ATW_MSG_SIGNALING);
      msg.domain_num = 8'(d);
      msg.sig_subtype = `ATW_ORG_SUB_GPTP_CAP;
      msg.sig_int0 = 8'(LOG_ANNOUNCE);
      node.send(msg, depart, good);
      msg = node.new_msg(`ATW_MSG_SIGNALING);
      msg.domain_num = 8'(d);
      msg.sig_subtype = `ATW_ORG_SUB_MSG_INT;
      msg.sig_int0 = 8'h80;
      msg.sig_int1 = 8'h80;
      msg.sig_int2 = 8'h80;
      msg.sig_flags = 8'h07;
      node.send(msg, depart, good);
    end
    wait_ns(interval_ns);
  end
endtask

// Print oneStepTxOper of every port of a domain
task automatic onestep_show_oper(int i, int d);
  logic [31:0] value;
  logic [31:0] neighbour;
  apb_read(i, SYNC_ONE_STEP_OPER(d), value);
  apb_read(i, BMCA_REG(d, 'h48), neighbour);
  $display("onestep: hop %0d domain %0d ONE_STEP_OPER %h, NBR_STATUS %h", i + 1, d, value, neighbour);
endtask

// Pdelay_Req ingress time at a port, from the MAC RX timestamp model
function automatic void onestep_rx_frame(int i, int p, atw_bytes_t frame, atw_fine_t ts);
  atw_parsed_t parsed;
  if (!atw_fcs_ok(frame)) return;
  parsed = atw_parse(frame);
  if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2 || parsed.msg.msg_type != `ATW_MSG_PDELAY_REQ) return;
  if (onestep_req_t2[i][p].num() > 64) onestep_req_t2[i][p].delete();
  onestep_req_t2[i][p][{parsed.msg.src_id, parsed.msg.seq}] = ts;
endfunction

// Grandmaster one-step Sync against the domain time of its departure
function automatic void onestep_check_gm(int i, int p, atw_msg_t msg, atw_fine_t departure);
  logic [79:0] origin;
  atw_ivl_t corr;
  atw_ivl_t diff;
  atw_onestep_origin(departure, origin, corr);
  diff = atw_ivl_t'(msg.corr) - corr;
  onestep_sync_checked[i]++;
  onestep_gm_checked[i]++;
  if (msg.origin != origin || diff > TOLERANCE_LSB || diff < -TOLERANCE_LSB) begin
    onestep_sync_failed[i]++;
    inst[i].error($sformatf("port %0d one-step Sync seq %0d origin %0d s %0d ns corr %0d, model %0d s %0d ns corr %0d (2^-16 ns)",
                            p, msg.seq, msg.origin[79:32], msg.origin[31:0], atw_ivl_t'(msg.corr),
                            origin[79:32], origin[31:0], corr));
  end
  if (msg.csro != 0) inst[i].error($sformatf("port %0d grandmaster one-step Sync csro %0d", p, int'(msg.csro)));
endfunction

// Relayed one-step Sync against the testbench's ingress and departure times
function automatic void onestep_check_relay(int i, int p, atw_msg_t msg, atw_fine_t departure);
  atw_fine_t origin;
  atw_accepted_t entry;
  atw_ivl_t got;
  bit matched;
  string detail;
  origin = atw_wts_to_fine(msg.origin);
  if (!inst[i].accepted.exists(msg.domain_num) || !inst[i].accepted[msg.domain_num].exists(origin)) begin
    onestep_sync_failed[i]++;
    inst[i].error($sformatf("port %0d relayed one-step Sync seq %0d from no Sync the model accepted", p, msg.seq));
    return;
  end
  entry = inst[i].accepted[msg.domain_num][origin];
  if (entry.relayed & (1 << p)) inst[i].error($sformatf("port %0d relayed one Sync twice (seq %0d)", p, msg.seq));
  entry.relayed |= 1 << p;
  inst[i].accepted[msg.domain_num][origin] = entry;

  // Any peer delay state of the last few exchanges may be in force
  got = atw_ivl_t'(msg.corr);
  matched = 0;
  detail = "";
  for (int k = entry.pd.size() - 1; k >= 0 && !matched; k--) begin
    int rr;
    atw_ivl_t model;
    atw_ivl_t diff;
    rr = atw_rate_ratio(entry.csro, entry.pd[k].nrr_eps);
    model = atw_onestep_relay(entry.corr, rr, entry.pd[k].nrr_eps, entry.pd[k].mld, departure, entry.t_in);
    diff = got - model;
    if (diff >= -TOLERANCE_LSB && diff <= TOLERANCE_LSB) begin
      matched = 1;
      if (msg.csro != rr) begin
        inst[i].error($sformatf("port %0d one-step Sync cumulativeScaledRateOffset %0d, model %0d", p,
                                int'(msg.csro), rr));
      end
    end else begin
      detail = {detail, $sformatf(" model %0.5f ns (diff %0d LSB)", real'(model) / 65536.0, diff)};
    end
  end
  onestep_sync_checked[i]++;
  if (!matched) begin
    onestep_sync_failed[i]++;
    inst[i].error($sformatf("port %0d one-step Sync seq %0d correction %0.5f ns:%s%s", p, msg.seq,
                            real'(got) / 65536.0, detail,
                            (entry.pd.size() == 0) ? " no peer delay exchange completed" : ""));
  end
endfunction

// One-step Pdelay_Resp: t2 of the request and t3 - t2 from the departure
function automatic void onestep_check_resp(int i, int p, atw_msg_t msg, atw_fine_t departure);
  logic [79:0] receipt;
  atw_ivl_t corr;
  atw_ivl_t diff;
  if (!onestep_req_t2[i][p].exists({msg.req_id, msg.seq})) begin
    onestep_resp_failed[i]++;
    inst[i].error($sformatf("port %0d one-step Pdelay_Resp seq %0d answers no Pdelay_Req received", p, msg.seq));
    return;
  end
  atw_onestep_pdelay_resp(onestep_req_t2[i][p][{msg.req_id, msg.seq}], departure, receipt, corr);
  onestep_req_t2[i][p].delete({msg.req_id, msg.seq});
  diff = atw_ivl_t'(msg.corr) - corr;
  onestep_resp_checked[i]++;
  if (msg.origin != receipt || diff > TOLERANCE_LSB || diff < -TOLERANCE_LSB) begin
    onestep_resp_failed[i]++;
    inst[i].error($sformatf("port %0d one-step Pdelay_Resp seq %0d t2 %0d ns corr %0d, model %0d ns corr %0d (2^-16 ns)",
                            p, msg.seq, msg.origin[31:0], atw_ivl_t'(msg.corr), receipt[31:0], corr));
  end
endfunction

// Check one PHY TX frame with its sof cycle, phase and domain times
function automatic void onestep_tx_frame(int i, int p, atw_bytes_t frame, longint cycle, int phase,
                                         atw_fine_t tod[ND], bit err);
  atw_parsed_t parsed;
  atw_msg_t msg;
  atw_fine_t local_departure;
  atw_fine_t domain_departure;
  bit one_step;
  if (err || !inst[i].local_valid) return;
  if (inst[i].transit_src_mac != 0 && atw_get(frame, 6, 6) == inst[i].transit_src_mac) begin
    tc_check_frame(i, p, frame, cycle, phase);
    return;
  end
  parsed = atw_parse(frame);
  if (!parsed.is_ptp) return;
  if (parsed.encap != ATW_ENC_L2 || !parsed.fcs_ok) return;
  msg = parsed.msg;
  local_departure = inst[i].egress_ts(p, cycle, phase);
  one_step = !msg.flags[`ATW_FLAG_TWO_STEP];
  case (msg.msg_type)
    `ATW_MSG_SYNC: begin
      if (msg.domain_num >= ND) return;
      domain_departure = tod[msg.domain_num] + atw_ivl_to_fine(inst[i].tx_lat[p]) + atw_fine_t'(phase) * PHASE_FINE;
      onestep_last_sync_cycle[i] = cycle;
      onestep_last_sof_tod[i] = tod[msg.domain_num];
      onestep_last_departure[i] = domain_departure;
      if (one_step) onestep_syncs[i]++;
      else onestep_twostep_syncs[i]++;
      if (onestep_strict && one_step != onestep_tx[i][p]) begin
        onestep_mode_errors[i]++;
        inst[i].error($sformatf("port %0d sent a %s Sync (seq %0d)", p, one_step ? "one-step" : "two-step", msg.seq));
      end
      if (!one_step) return;
      if (msg.length != `ATW_LEN_SYNC_1STEP || !msg.fu_tlv) begin
        inst[i].error($sformatf("port %0d one-step Sync with messageLength %0d", p, msg.length));
      end
      if (onestep_gm[i][msg.domain_num]) onestep_check_gm(i, p, msg, domain_departure);
      else if (msg.domain_num == 0) onestep_check_relay(i, p, msg, local_departure);
    end
    `ATW_MSG_PDELAY_RESP: begin
      if (!one_step) begin
        onestep_twostep_resps[i]++;
        if (onestep_strict && onestep_resp[i][p]) begin
          onestep_mode_errors[i]++;
          inst[i].error($sformatf("port %0d sent a two-step Pdelay_Resp (seq %0d)", p, msg.seq));
        end
        return;
      end
      onestep_check_resp(i, p, msg, local_departure);
    end
    default: ;
  endcase
endfunction

// Follow the PHY TX and MAC RX streams of ports 0 and 1 of one instance
task automatic onestep_monitor(int i);
  atw_bytes_t tx_bytes[2];
  atw_bytes_t rx_bytes[2];
  bit tx_open[2];
  bit rx_open[2];
  longint tx_cycle[2];
  int tx_phase[2];
  atw_fine_t tx_tod[2][ND];
  atw_fine_t rx_ts[2];
  logic [15:0] data;
  for (int p = 0; p < 2; p++) begin
    tx_open[p] = 0;
    rx_open[p] = 0;
  end
  forever begin
    wait_cycles(i, 1);
    #1;
    if (!inst[i].rst_n) continue;
    for (int p = 0; p < 2; p++) begin
      // Beats accepted by the PHY TX adapter
      if (inst[i].vif.phy_tx_valid[p] === 1'b1 && inst[i].vif.phy_tx_ready[p] === 1'b1) begin
        if (inst[i].vif.phy_tx_sof[p]) begin
          tx_open[p] = 1;
          tx_bytes[p].delete();
          tx_cycle[p] = inst[i].cycle;
          tx_phase[p] = inst[i].tx_phase[p];
          for (int d = 0; d < ND; d++) tx_tod[p][d] = inst[i].tod_fine(d);
        end
        if (tx_open[p]) begin
          data = inst[i].vif.phy_tx_data[16*p+:16];
          tx_bytes[p].push_back(data[15:8]);
          if (!(inst[i].vif.phy_tx_eof[p] && inst[i].vif.phy_tx_odd[p])) tx_bytes[p].push_back(data[7:0]);
          if (inst[i].vif.phy_tx_eof[p]) begin
            tx_open[p] = 0;
            onestep_tx_frame(i, p, tx_bytes[p], tx_cycle[p], tx_phase[p], tx_tod[p],
                             inst[i].vif.phy_tx_err[p]);
          end
        end
      end

      // MAC RX beats with the model's ingress timestamp
      if (inst[i].vif.mac_rx_valid[p] === 1'b1) begin
        if (inst[i].vif.mac_rx_sof[p]) begin
          rx_open[p] = 1;
          rx_bytes[p].delete();
          rx_ts[p] = inst[i].mac_rx_ts_fine[p];
        end
        if (rx_open[p]) begin
          data = inst[i].vif.mac_rx_data[16*p+:16];
          rx_bytes[p].push_back(data[15:8]);
          if (!(inst[i].vif.mac_rx_eof[p] && inst[i].vif.mac_rx_odd[p])) rx_bytes[p].push_back(data[7:0]);
          if (inst[i].vif.mac_rx_eof[p]) begin
            rx_open[p] = 0;
            if (!inst[i].vif.mac_rx_err[p]) onestep_rx_frame(i, p, rx_bytes[p], rx_ts[p]);
          end
        end
      end
    end
  end
endtask

// Print and check the one-step figures of every hop
task automatic onestep_report(int count, int min_syncs, int min_resps);
  for (int i = 0; i < count; i++) begin
    $display("onestep: hop %0d Syncs one-step %0d two-step %0d, one-step Syncs checked %0d failed %0d, one-step Pdelay_Resp checked %0d failed %0d, two-step Pdelay_Resp %0d, relayed Follow_Ups checked %0d failed %0d",
             i + 1, onestep_syncs[i], onestep_twostep_syncs[i], onestep_sync_checked[i],
             onestep_sync_failed[i], onestep_resp_checked[i], onestep_resp_failed[i],
             onestep_twostep_resps[i], inst[i].relay_checked, inst[i].relay_failed);
    if (onestep_tx[i][1] && onestep_sync_checked[i] < min_syncs) begin
      inst[i].error($sformatf("only %0d one-step Syncs checked on port 1", onestep_sync_checked[i]));
    end
    if (!onestep_tx[i][1] && !onestep_gm[i][0] && inst[i].relay_checked < min_syncs) begin
      inst[i].error($sformatf("only %0d relayed Follow_Ups checked on port 1", inst[i].relay_checked));
    end
    if (onestep_resp[i][1] && onestep_resp_checked[i] < min_resps) begin
      inst[i].error($sformatf("only %0d one-step Pdelay_Resp checked", onestep_resp_checked[i]));
    end
  end
endtask

// Line of instances whose Sync and Pdelay_Resp modes follow one_step
task automatic onestep_line(string label, bit gm_one_step, bit gm_resp_one_step,
                            bit partner_resp_one_step, bit one_step[MAX_HOPS]);
  bit locked;
  start_watchdog(6_000_000);
  onestep_clear_counts();
  build_line(hops, 100.0);
  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  gm.two_step = !gm_one_step;
  gm.one_step_resp = gm_resp_one_step;
  gm.initiate_pdelay = 1;
  partner.one_step_resp = partner_resp_one_step;
  set_oscillator(gm.osc, 90.0, 100.0);
  set_oscillator(partner.osc, 90.0, 100.0);
  for (int i = 0; i < hops; i++) begin
    set_oscillator(inst[i].osc, 90.0, 100.0);
    inst[i].steps_allowed[0] = 100;
    $display("%s: hop %0d %s, oscillator %0.2f ppm, drift %0.2f ppm/s", label, i + 1,
             one_step[i] ? "one-step" : "two-step", inst[i].osc.ppm, inst[i].osc.drift);
  end
  $display("%s: grandmaster Sync %s, responder %s; partner responder %s", label,
           gm_one_step ? "one-step" : "two-step", gm_resp_one_step ? "one-step" : "two-step",
           partner_resp_one_step ? "one-step" : "two-step");
  // Start the monitors before reset release, because the instances answer each
  // other's Pdelay_Req while the later ones are still being configured
  for (int i = 0; i < hops; i++) begin
    automatic int index = i;
    fork
      onestep_monitor(index);
    join_none
  end

  power_up(hops);
  for (int i = 0; i < hops; i++) begin
    configure(i);
    onestep_configure(i, 0, one_step[i], 1, one_step[i]);
    onestep_configure(i, 1, one_step[i], 1, one_step[i]);

    // Signaling carries oneStepReceive to the upstream neighbour
    apb_write(i, BMCA_REG(0, 'h24), ANNOUNCE_CYCLES);
    apb_write(i, BMCA_REG(0, 'h28), 32'(8'(LOG_ANNOUNCE)));
    apb_write(i, BMCA_CFG(0), 32'h2);
  end
  gm.run();
  partner.run();
  fork
    onestep_signal(partner, ANNOUNCE_NS, 1);
  join_none

  // Lock, then hold every port to its mode and measure
  wait_lock(hops, 300, locked);
  if (!locked) finish(hops);
  wait_ns(20.0 * SYNC_NS);
  onestep_strict = 1;
  for (int i = 0; i < hops; i++) begin
    inst[i].steps_allowed[0] = inst[i].steps_seen[0];
    inst[i].start_te(15.0 * real'(i + 1));
  end
  for (int n = 10; n <= 100; n += 10) begin
    wait_ns(10.0 * SYNC_NS);
    for (int i = 0; i < hops; i++) begin
      $display("%s: %0d of 100 Sync intervals, hop %0d domain 0 max|TE| so far %0.2f ns (limit %0.1f ns, %0d samples)",
               label, n, i + 1, inst[i].te_max, 15.0 * real'(i + 1), inst[i].te_samples);
    end
  end
  for (int i = 0; i < hops; i++) begin
    $display("%s: hop %0d domain 0 max|TE| %0.2f ns (limit %0.1f ns, %0d samples, mean %0.2f ns)",
             label, i + 1, inst[i].te_max, 15.0 * real'(i + 1), inst[i].te_samples,
             (inst[i].te_samples > 0) ? inst[i].te_sum / real'(inst[i].te_samples) : 0.0);
    if (inst[i].te_samples == 0) inst[i].error("no time error samples");
  end

  // Peer delay results of every initiator port, against one-step and two-step responders
  for (int i = 0; i < hops; i++) check_pdelay_registers(i, 0);
  check_pdelay_registers(hops - 1, 1);
  $display("%s: responder checks by the grandmaster %0d, by the partner %0d", label, gm.pd_checked,
           partner.pd_checked);
  if (gm.pd_checked == 0 || partner.pd_checked == 0) begin
    failures++;
    $display("ERROR: a neighbour checked no exchange of the design's responder");
  end
  for (int i = 0; i < hops; i++) onestep_show_oper(i, 0);
  onestep_report(hops, 50, 5);
  finish(hops);
endtask

task automatic test_onestep_chain();
  bit one_step[MAX_HOPS];
  foreach (one_step[i]) one_step[i] = 1'b1;
  onestep_line("onestep_chain", 1, 1, 1, one_step);
endtask

task automatic test_mixed_chain();
  bit one_step[MAX_HOPS];
  foreach (one_step[i]) one_step[i] = (i % 2 == 0);
  onestep_line("mixed_chain", 0, 1, 0, one_step);
endtask
