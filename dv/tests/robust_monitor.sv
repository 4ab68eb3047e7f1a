// Robustness monitors

localparam real ROBUST_BAND_NS = 50000.0;

// Grandmaster model of each domain index, for the sample and time error checks
atw_gm robust_gm[ND];
atw_rx_cfg_t robust_rx_cfg;

// Servo samples
int robust_smp_checked[MAX_HOPS];
int robust_smp_unchecked;
int robust_smp_poisoned;
int robust_smp_unexplained;
real robust_smp_worst_ns;

// Recent samples of every instance, for the storm trace
typedef struct {
  real taken_ns;
  real offset_ns;
  real te_ns;
} robust_smp_entry_t;
localparam int ROBUST_SMP_KEPT = 64;
robust_smp_entry_t robust_smp_recent[MAX_HOPS][$];

// Frames seen at the instance ports
int robust_rx_reasons[MAX_HOPS][2][int];
atw_sync_pairing robust_pairing[MAX_HOPS][ND];
int robust_fu_out[MAX_HOPS][ND];
int robust_sync_out[MAX_HOPS][ND];
int robust_ann_out[MAX_HOPS];
int robust_pd_done[MAX_HOPS][2];
int robust_pd_multi[MAX_HOPS][2];
int robust_resp_out[MAX_HOPS][2];
int robust_resp_count[MAX_HOPS][2][logic [15:0]];
logic [79:0] robust_resp_src[MAX_HOPS][2][logic [15:0]];
atw_fine_t robust_req_t2[string][$];
atw_fine_t robust_resp_t3[string];
int robust_answers[string];
int robust_resp_checked;
int robust_rfu_checked;
int robust_mispaired;
int robust_twice_answered;
int robust_poison_relays;
atw_fine_t robust_poisoned[atw_fine_t];

// Time error of every domain
bit robust_te_on;
real robust_te_max[MAX_HOPS][ND];
real robust_te_sum[MAX_HOPS][ND];
int robust_te_samples[MAX_HOPS][ND];

function automatic void robust_reset_counts();
  robust_smp_unchecked = 0;
  robust_smp_poisoned = 0;
  robust_smp_unexplained = 0;
  robust_smp_worst_ns = 0.0;
  robust_resp_checked = 0;
  robust_rfu_checked = 0;
  robust_mispaired = 0;
  robust_twice_answered = 0;
  robust_poison_relays = 0;
  robust_te_on = 0;
  foreach (robust_smp_recent[i]) robust_smp_recent[i].delete();
  robust_rx_cfg = atw_rx_cfg_default();
  robust_rx_cfg.num_domains = ND;
  for (int i = 0; i < MAX_HOPS; i++) begin
    robust_smp_checked[i] = 0;
    robust_ann_out[i] = 0;
    for (int d = 0; d < ND; d++) begin
      robust_pairing[i][d] = new();
      robust_fu_out[i][d] = 0;
      robust_sync_out[i][d] = 0;
      robust_te_max[i][d] = 0.0;
      robust_te_sum[i][d] = 0.0;
      robust_te_samples[i][d] = 0;
    end
    for (int p = 0; p < 2; p++) begin
      robust_pd_done[i][p] = 0;
      robust_pd_multi[i][p] = 0;
      robust_resp_out[i][p] = 0;
    end
  end
  foreach (robust_gm[d]) robust_gm[d] = null;
endfunction

function automatic int robust_dom_index(logic [7:0] domain_number);
  for (int d = 0; d < ND; d++) begin
    if (robust_rx_cfg.enable[d] && robust_rx_cfg.domain_num[d] == domain_number) return d;
  end
  return -1;
endfunction

function automatic int robust_reason_count(int i, int p, atw_rx_reason_e reason);
  return robust_rx_reasons[i][p].exists(int'(reason)) ? robust_rx_reasons[i][p][int'(reason)] : 0;
endfunction

function automatic real robust_abs(real value);
  return (value < 0.0) ? -value : value;
endfunction

// ------------------------------------------------------------------
// Servo samples: compare each with the time error of its domain

function automatic void robust_smp_check(atw_smp_pkg::atw_smp_item_t item);
  int i;
  int d;
  atw_fine_t offset;
  atw_fine_t te;
  real diff;
  i = item.inst;
  d = int'(item.data[`ATW_S_DOM]);
  if (i < 0 || i >= MAX_HOPS || d >= ND || robust_gm[d] == null || !inst[i].rst_n) begin
    robust_smp_unchecked++;
    return;
  end
  offset = atw_offset_to_fine(atw_offset_unpack(item.data[`ATW_S_OFFSET]));
  te = inst[i].tod_fine(d) - robust_gm[d].gm_time(now_ns());
  diff = fine_to_ns(offset - te);
  robust_smp_checked[i]++;

  // Log the time error at the last clock edge, because the domain time holds
  // between edges and the time at this poll runs up to one cycle ahead
  robust_smp_recent[i].push_back('{now_ns(), fine_to_ns(offset),
                                   fine_to_ns(inst[i].tod_fine(d) - robust_gm[d].gm_time(inst[i].edge_ns))});
  if (robust_smp_recent[i].size() > ROBUST_SMP_KEPT) void'(robust_smp_recent[i].pop_front());

  // A sample 1 ms below the time error comes from a spoiled frame
  if (robust_abs(diff + atw_storm_pkg::STORM_POISON_NS) < ROBUST_BAND_NS) begin
    robust_smp_poisoned++;
    inst[i].error($sformatf("domain %0d servo sample %0.1f ns is from a spoiled frame (time error %0.1f ns)",
                            d, fine_to_ns(offset), fine_to_ns(te)));
  end else if (robust_abs(diff) > ROBUST_BAND_NS) begin
    robust_smp_unexplained++;
    inst[i].error($sformatf("domain %0d servo sample %0.1f ns matches no good Sync (time error %0.1f ns)",
                            d, fine_to_ns(offset), fine_to_ns(te)));
  end else if (robust_abs(diff) > robust_smp_worst_ns) begin
    robust_smp_worst_ns = robust_abs(diff);
  end
endfunction

task automatic robust_smp_watch();
  forever begin
    #(12.5ns);
    while (atw_smp_pkg::items.size() > 0) robust_smp_check(atw_smp_pkg::items.pop_front());
  end
endtask

// ------------------------------------------------------------------
// Frames at the PHY streams of one instance

function automatic string robust_key(int i, int p, logic [15:0] seq, logic [79:0] id,
                                     logic [79:0] responder = 0);
  return $sformatf("%0d/%0d/%0d/%h/%h", i, p, seq, id, responder);
endfunction

function automatic void robust_rx_frame(int i, int p, atw_bytes_t frame, bit err, longint cycle,
                                        int phase);
  atw_rx_reason_e reason;
  atw_parsed_t parsed;
  atw_msg_t msg;
  int d;
  reason = atw_rx_check(frame, err, robust_rx_cfg);
  if (!robust_rx_reasons[i][p].exists(int'(reason))) robust_rx_reasons[i][p][int'(reason)] = 0;
  robust_rx_reasons[i][p][int'(reason)]++;
  if (reason != ATW_RX_OK) return;
  parsed = atw_parse(frame);
  if (parsed.encap != ATW_ENC_L2) return;
  msg = parsed.msg;
  case (msg.msg_type)
    `ATW_MSG_PDELAY_REQ: begin
      // Keep every copy of a repeated request with its own ingress time
      if (inst[i].local_valid) robust_req_t2[robust_key(i, p, msg.seq, msg.src_id)].push_back(inst[i].ingress_ts(p, cycle, phase));
    end
    `ATW_MSG_PDELAY_RESP: if (msg.req_id == inst[i].register_identity(p)) begin
      if (!robust_resp_count[i][p].exists(msg.seq)) robust_resp_count[i][p][msg.seq] = 0;
      robust_resp_count[i][p][msg.seq]++;
      if (robust_resp_count[i][p][msg.seq] == 2) robust_pd_multi[i][p]++;
      robust_resp_src[i][p][msg.seq] = msg.src_id;
    end
    `ATW_MSG_PDELAY_RFU: if (msg.req_id == inst[i].register_identity(p)) begin
      if (robust_resp_count[i][p].exists(msg.seq) && robust_resp_count[i][p][msg.seq] == 1 &&
          robust_resp_src[i][p][msg.seq] == msg.src_id) begin
        robust_pd_done[i][p]++;
      end
    end
    `ATW_MSG_SYNC: if (p == inst[i].slave_port) begin
      d = robust_dom_index(msg.domain_num);
      if (d >= 0) void'(robust_pairing[i][d].sync_in(msg.seq, msg.src_id));
    end
    `ATW_MSG_FOLLOW_UP: if (p == inst[i].slave_port) begin
      d = robust_dom_index(msg.domain_num);
      if (d >= 0) void'(robust_pairing[i][d].follow_up_in(msg.seq, msg.src_id));
    end
    default: ;
  endcase
endfunction

function automatic void robust_tx_frame(int i, int p, atw_bytes_t frame, bit err, longint cycle,
                                        int phase);
  atw_parsed_t parsed;
  atw_msg_t msg;
  string key;
  atw_fine_t carried;
  int d;
  if (err) return;
  parsed = atw_parse(frame);
  if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2 || !inst[i].local_valid) return;
  msg = parsed.msg;
  carried = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(atw_ivl_t'(msg.corr));
  d = robust_dom_index(msg.domain_num);
  case (msg.msg_type)
    `ATW_MSG_SYNC: if (d >= 0) robust_sync_out[i][d]++;
    `ATW_MSG_FOLLOW_UP: begin
      if (d >= 0) robust_fu_out[i][d]++;
      if (robust_poisoned.exists(atw_wts_to_fine(msg.origin))) begin
        robust_poison_relays++;
        inst[i].error($sformatf("port %0d relayed the Follow_Up of a spoiled pair (seq %0d)", p, msg.seq));
      end
    end
    `ATW_MSG_ANNOUNCE: if (p == 1) robust_ann_out[i]++;

    // Every Pdelay_Resp carries the ingress time of the request it answers
    `ATW_MSG_PDELAY_RESP: begin
      key = robust_key(i, p, msg.seq, msg.req_id);
      robust_resp_out[i][p]++;
      if (!robust_answers.exists(key)) robust_answers[key] = 0;
      robust_answers[key]++;
      if (robust_answers[key] > 1) begin
        robust_twice_answered++;
        inst[i].error($sformatf("port %0d answered Pdelay_Req seq %0d of %h twice", p, msg.seq, msg.req_id));
      end
      // Accept the ingress time of any copy, because the port answers whichever it takes
      if (robust_req_t2.exists(key)) begin
        bit found;
        string copies;
        found = 0;
        copies = "";
        foreach (robust_req_t2[key][k]) begin
          if (carried == robust_req_t2[key][k]) found = 1;
          copies = {copies, $sformatf(" %0.5f", fine_to_ns(robust_req_t2[key][k]))};
        end
        robust_resp_checked++;
        if (!found) begin
          robust_mispaired++;
          inst[i].error($sformatf("port %0d Pdelay_Resp seq %0d carries t2 %0.5f ns, request ingress%s ns",
                                  p, msg.seq, fine_to_ns(carried), copies));
        end
        robust_req_t2.delete(key);
      end
      robust_resp_t3[robust_key(i, p, msg.seq, msg.req_id, msg.src_id)] = inst[i].egress_ts(p, cycle, phase);
    end

    // Every Pdelay_Resp_Follow_Up carries the egress time of its own Pdelay_Resp
    `ATW_MSG_PDELAY_RFU: begin
      key = robust_key(i, p, msg.seq, msg.req_id, msg.src_id);
      robust_rfu_checked++;
      if (!robust_resp_t3.exists(key)) begin
        robust_mispaired++;
        inst[i].error($sformatf("port %0d Pdelay_Resp_Follow_Up seq %0d without a Pdelay_Resp of the same sourcePortIdentity %h",
                                p, msg.seq, msg.src_id));
      end else begin
        if (carried != robust_resp_t3[key]) begin
          robust_mispaired++;
          inst[i].error($sformatf("port %0d Pdelay_Resp_Follow_Up seq %0d carries t3 %0.5f ns, Pdelay_Resp egress %0.5f ns",
                                  p, msg.seq, fine_to_ns(carried), fine_to_ns(robust_resp_t3[key])));
        end
        robust_resp_t3.delete(key);
      end
    end
    default: ;
  endcase
endfunction

task automatic robust_frame_watch(int i);
  atw_bytes_t rx_bytes[2];
  atw_bytes_t tx_bytes[2];
  bit rx_in[2];
  bit tx_in[2];
  longint rx_cycle[2];
  longint tx_cycle[2];
  int rx_phase[2];
  int tx_phase[2];
  logic [15:0] data;
  for (int p = 0; p < 2; p++) begin
    rx_in[p] = 0;
    tx_in[p] = 0;
  end
  forever begin
    wait_cycles(i, 1);
    #1;
    if (!inst[i].rst_n) begin
      for (int p = 0; p < 2; p++) begin
        rx_in[p] = 0;
        tx_in[p] = 0;
      end
      continue;
    end
    for (int p = 0; p < 2; p++) begin
      // Ingress, as the adapter presents it
      if (inst[i].vif.phy_rx_valid[p] === 1'b1) begin
        if (inst[i].vif.phy_rx_sof[p]) begin
          rx_in[p] = 1;
          rx_bytes[p].delete();
          rx_cycle[p] = inst[i].cycle;
          rx_phase[p] = int'(inst[i].vif.phy_rx_phase[4*p+:4]);
        end
        if (rx_in[p]) begin
          data = inst[i].vif.phy_rx_data[16*p+:16];
          rx_bytes[p].push_back(data[15:8]);
          if (!(inst[i].vif.phy_rx_eof[p] && inst[i].vif.phy_rx_odd[p])) rx_bytes[p].push_back(data[7:0]);
          if (inst[i].vif.phy_rx_eof[p]) begin
            rx_in[p] = 0;
            robust_rx_frame(i, p, rx_bytes[p], inst[i].vif.phy_rx_err[p], rx_cycle[p], rx_phase[p]);
          end
        end
      end

      // Egress beats accepted by the adapter
      if (inst[i].vif.phy_tx_valid[p] === 1'b1 && inst[i].vif.phy_tx_ready[p] === 1'b1) begin
        if (inst[i].vif.phy_tx_sof[p]) begin
          tx_in[p] = 1;
          tx_bytes[p].delete();
          tx_cycle[p] = inst[i].cycle;
          tx_phase[p] = inst[i].tx_phase[p];
        end
        if (tx_in[p]) begin
          data = inst[i].vif.phy_tx_data[16*p+:16];
          tx_bytes[p].push_back(data[15:8]);
          if (!(inst[i].vif.phy_tx_eof[p] && inst[i].vif.phy_tx_odd[p])) tx_bytes[p].push_back(data[7:0]);
          if (inst[i].vif.phy_tx_eof[p]) begin
            tx_in[p] = 0;
            robust_tx_frame(i, p, tx_bytes[p], inst[i].vif.phy_tx_err[p], tx_cycle[p], tx_phase[p]);
          end
        end
      end
    end
  end
endtask

// ------------------------------------------------------------------
// Time error of every domain against its grandmaster, every 16 cycles

task automatic robust_te_watch(int i);
  forever begin
    wait_cycles(i, 16);
    if (!robust_te_on || !inst[i].rst_n) continue;
    for (int d = 0; d < ND; d++) begin
      real te;
      if (robust_gm[d] == null) continue;
      te = fine_to_ns(inst[i].tod_fine(d) - robust_gm[d].gm_time(inst[i].edge_ns));
      if (robust_abs(te) > robust_te_max[i][d]) robust_te_max[i][d] = robust_abs(te);
      robust_te_sum[i][d] += te;
      robust_te_samples[i][d]++;
    end
  end
endtask

function automatic void robust_te_start();
  for (int i = 0; i < MAX_HOPS; i++) begin
    for (int d = 0; d < ND; d++) begin
      robust_te_max[i][d] = 0.0;
      robust_te_sum[i][d] = 0.0;
      robust_te_samples[i][d] = 0;
    end
  end
  robust_te_on = 1;
endfunction

// Start the monitors of the first count instances
task automatic robust_watch(int count);
  fork
    robust_smp_watch();
  join_none
  for (int i = 0; i < count; i++) begin
    fork
      automatic int index = i;
      robust_frame_watch(index);
      robust_te_watch(index);
    join_none
  end
endtask

// Copy the spoiled pairs of a grandmaster to the relay checks as they appear
task automatic robust_follow_poison(atw_gm source, int count);
  int taken;
  taken = 0;
  forever begin
    wait_ns(SYNC_NS);
    while (taken < source.poisoned.size()) begin
      robust_poisoned[source.poisoned[taken]] = source.poisoned[taken];
      for (int i = 0; i < count; i++) inst[i].poisoned.push_back(source.poisoned[taken]);
      taken++;
    end
  end
endtask

// ------------------------------------------------------------------
// Register helpers

task automatic robust_read_rx(int i, int p, output logic [31:0] values[ATW_RX_COUNTERS]);
  for (int c = 0; c < ATW_RX_COUNTERS; c++) apb_read(i, PORT_RX(p, 4 * c), values[c]);
endtask

// Domain index d with its domainNumber, compressed intervals, port 0 slave and port 1 master
task automatic robust_configure_domain(int i, int d, int domain_number);
  apb_write(i, SYNC_INTERVAL(d), SYNC_CYCLES);
  apb_write(i, SYNC_LOG_INTERVAL(d), 32'(8'(LOG_SYNC)));
  apb_write(i, SYNC_RECEIPT_TIMEOUT(d), 3 * SYNC_CYCLES);
  apb_write(i, ANN_INTERVAL(d), ANNOUNCE_CYCLES);
  apb_write(i, ANN_LOG_INTERVAL(d), 32'(8'(LOG_ANNOUNCE)));
  apb_write(i, ANN_RECEIPT_TIMEOUT(d), 3 * ANNOUNCE_CYCLES);
  apb_write(i, PORT_ROLE(d), (ROLE_SLAVE << 0) | (ROLE_MASTER << 2));
  apb_write(i, DOM_CFG(d), dom_cfg_value(1, domain_number));
  robust_rx_cfg.enable[d] = 1;
  robust_rx_cfg.domain_num[d] = 8'(domain_number);
endtask

// Median window and outlier gate of a domain's servo
task automatic robust_servo_filter(int i, int d, int window, int gate_ns);
  apb_write(i, SERVO_REG(d, 'h18), 32'(gate_ns));
  apb_write(i, SERVO_CFG(d), 32'h1 | (32'(window) << 8));
endtask

// Wait until every listed domain of every instance is locked
task automatic robust_wait_lock(int count, bit domains[ND], int max_syncs, output bit locked,
                                output int waited);
  logic [31:0] status;
  waited = 0;
  locked = 0;
  while (!locked && waited < max_syncs) begin
    wait_ns(10.0 * SYNC_NS);
    waited += 10;
    locked = 1;
    for (int i = 0; i < count; i++) begin
      for (int d = 0; d < ND; d++) begin
        if (!domains[d]) continue;
        apb_read(i, SERVO_STATUS(d), status);
        if (status[1:0] != `ATW_SERVO_LOCKED) locked = 0;
      end
    end
  end
  for (int i = 0; i < count; i++) begin
    for (int d = 0; d < ND; d++) begin
      if (!domains[d]) continue;
      apb_read(i, SERVO_STATUS(d), status);
      $display("lock: hop %0d domain %0d servo STATUS %h after %0d Syncs", i + 1, d, status, waited);
      if (status[1:0] != `ATW_SERVO_LOCKED) inst[i].error($sformatf("domain %0d servo not locked after %0d Syncs", d, waited));
    end
  end
endtask
