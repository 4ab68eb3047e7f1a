// Transparent-clock editing of transit event messages

localparam logic [47:0] TC_SRC_MAC = 48'h02_54_43_00_00_01;
localparam int TC_CFG = 'h300;
localparam int TC_EDITED = 'h310;
localparam int TC_CSUM_UPDATED = 'h314;
localparam int TC_EDIT_SKIPPED = 'h318;

atw_mac_frame tc_sent[NP][$];
bit tc_fcs_bad[NP][$];
string tc_label[NP][$];
logic [1:0] tc_cfg[NP];
int tc_checked;
int tc_edited;
int tc_unchanged;
int tc_failed;
int tc_expect_edited[NP];
int tc_expect_csum[NP];
int tc_serial;

// First byte at which two frames differ, -1 when equal
function automatic int tc_first_diff(atw_bytes_t a, atw_bytes_t b);
  for (int k = 0; k < a.size() || k < b.size(); k++) begin
    if (k >= a.size() || k >= b.size() || a[k] != b[k]) return k;
  end
  return -1;
endfunction

// rateRatio of domain 0 as the model has it for the last few accepted Syncs
function automatic void tc_rates(int i, ref int rates[$]);
  atw_fine_t key;
  int n;
  rates.delete();
  n = 0;
  if (!inst[i].accepted.exists(8'd0) || !inst[i].accepted[8'd0].last(key)) return;
  do begin
    atw_accepted_t entry;
    entry = inst[i].accepted[8'd0][key];
    if (entry.pd.size() == 0) rates.push_back(atw_rate_ratio(entry.csro, 0));
    foreach (entry.pd[k]) rates.push_back(atw_rate_ratio(entry.csro, entry.pd[k].nrr_eps));
    n++;
  end while (n < 3 && inst[i].accepted[8'd0].prev(key));
endfunction

// Check one transit frame at PHY TX against the frame the MAC sent
function automatic void tc_check_frame(int i, int p, atw_bytes_t frame, longint cycle, int phase);
  atw_mac_frame sent;
  atw_tc_frame_t info;
  atw_bytes_t expected;
  atw_fine_t egress;
  atw_fine_t ingress;
  atw_ivl_t got;
  atw_ivl_t best;
  atw_ivl_t unscaled;
  int rates[$];
  atw_ivl_t links[$];
  bit matched;
  bit bad;
  string label;
  int diff_at;
  if (tc_sent[p].size() == 0) begin
    tc_failed++;
    inst[i].error($sformatf("port %0d transit frame of %0d bytes that the MAC did not send", p, frame.size()));
    return;
  end
  sent = tc_sent[p].pop_front();
  bad = tc_fcs_bad[p].pop_front();
  label = tc_label[p].pop_front();
  info = atw_tc_classify(sent.data, tc_cfg[p]);
  tc_checked++;

  // Frames that are not edited leave unchanged, FCS included
  if (!info.edit) begin
    diff_at = tc_first_diff(frame, sent.data);
    tc_unchanged++;
    if (diff_at >= 0) begin
      tc_failed++;
      inst[i].error($sformatf("port %0d %s (TC_CFG %0d) changed at byte %0d", p, label, tc_cfg[p], diff_at));
    end
    return;
  end

  // Correction against every rateRatio and link delay the model allows
  egress = inst[i].egress_ts(p, cycle, phase);
  ingress = atw_ts_to_fine(atw_ts_unpack(sent.ts));
  got = (frame.size() >= info.ptp_offset + 16) ? atw_ivl_t'(atw_get(frame, info.ptp_offset + ATW_CORR_OFFSET, 8)) : 0;
  if (info.domain_num == 0 && info.major_sdo == `ATW_SDO_GPTP) tc_rates(i, rates);
  else rates.push_back(0);
  links.delete();
  if (info.add_link) foreach (inst[i].pd_hist[sent.in_port][k]) links.push_back(inst[i].pd_hist[sent.in_port][k].mld);
  else links.push_back(0);
  matched = 0;
  best = 0;
  foreach (rates[r]) begin
    foreach (links[l]) begin
      atw_ivl_t model;
      atw_ivl_t diff;
      model = atw_tc_corr(info.corr, egress, ingress, rates[r], info.add_link, links[l]);
      if (r == 0 && l == 0) best = model;
      diff = got - model;
      if (!matched && diff >= -TOLERANCE_LSB && diff <= TOLERANCE_LSB) begin
        matched = 1;
        best = got;
      end
    end
  end
  tc_edited++;
  if (rates.size() == 0 || links.size() == 0) begin
    tc_failed++;
    inst[i].error($sformatf("port %0d %s: the model has no %s", p, label,
                            (rates.size() == 0) ? "rateRatio" : "link delay"));
    return;
  end
  if (!matched) begin
    tc_failed++;
    unscaled = atw_tc_corr(info.corr, egress, ingress, 0, info.add_link, links[0]);
    inst[i].error($sformatf("port %0d %s (TC_CFG %0d): correction moved by %0.5f ns, model %0.5f ns (rateRatio %0.3f ppm), unscaled %0.5f ns",
                            p, label, tc_cfg[p], real'(got - info.corr) / 65536.0,
                            real'(best - info.corr) / 65536.0, real'(rates[0]) / 2.0 ** 41 * 1.0e6,
                            real'(unscaled - info.corr) / 65536.0));
  end

  // Checksum and FCS follow from the correction sent
  expected = atw_tc_edit_frame(sent.data, info, best, bad);
  diff_at = tc_first_diff(frame, expected);
  if (diff_at >= 0) begin
    string region;
    if (diff_at >= info.ptp_offset + ATW_CORR_OFFSET && diff_at < info.ptp_offset + ATW_CORR_OFFSET + 8) region = "correctionField";
    else if (info.udp && (diff_at == info.udp_first + 6 || diff_at == info.udp_first + 7)) region = "UDP checksum";
    else if (diff_at >= expected.size() - 4) region = bad ? "FCS (bit 0 of the new FCS inverted)" : "FCS";
    else region = "frame";
    tc_failed++;
    inst[i].error($sformatf("port %0d %s (TC_CFG %0d): %s differs from the model at byte %0d (sent %02h, model %02h)",
                            p, label, tc_cfg[p], region, diff_at,
                            (diff_at < frame.size()) ? frame[diff_at] : 8'h00,
                            (diff_at < expected.size()) ? expected[diff_at] : 8'h00));
  end
  if (!bad) begin
    atw_parsed_t parsed;
    parsed = atw_parse(frame);
    if (!parsed.fcs_ok || (info.udp && !parsed.udp_csum_ok)) begin
      tc_failed++;
      inst[i].error($sformatf("port %0d %s: FCS %0s, UDP checksum %0s", p, label,
                              parsed.fcs_ok ? "good" : "bad", parsed.udp_csum_ok ? "good" : "bad"));
    end
  end else if (atw_fcs_ok(frame)) begin
    tc_failed++;
    inst[i].error($sformatf("port %0d %s came with a bad FCS and left with a good one", p, label));
  end
endfunction

// Insert VLAN tags after the source address of a frame and renew its FCS
function automatic atw_bytes_t tc_add_tags(atw_bytes_t frame, int tags);
  atw_bytes_t body;
  for (int k = 0; k < 12; k++) body.push_back(frame[k]);
  if (tags == 2) begin
    atw_put(body, `ATW_ETHERTYPE_QINQ, 2);
    atw_put(body, 16'h6005, 2);
  end
  if (tags >= 1) begin
    atw_put(body, `ATW_ETHERTYPE_VLAN, 2);
    atw_put(body, 16'h6006, 2);
  end
  for (int k = 12; k < frame.size() - 4; k++) body.push_back(frame[k]);
  return atw_fcs_append(body);
endfunction

// Give an untagged IPv4 frame a 24-byte header (IHL 6)
function automatic atw_bytes_t tc_ipv4_options(atw_bytes_t frame);
  atw_bytes_t body;
  atw_bytes_t header;
  logic [15:0] total;
  logic [15:0] csum;
  for (int k = 0; k < 34; k++) body.push_back(frame[k]);
  atw_put(body, 32'h0101_0100, 4);
  for (int k = 34; k < frame.size() - 4; k++) body.push_back(frame[k]);
  body[14] = 8'h46;
  total = {body[16], body[17]} + 16'd4;
  body[16] = total[15:8];
  body[17] = total[7:0];
  body[24] = 0;
  body[25] = 0;
  for (int k = 14; k < 38; k++) header.push_back(body[k]);
  csum = ~atw_ones_sum(header, 0, 24);
  body[24] = csum[15:8];
  body[25] = csum[7:0];
  return atw_fcs_append(body);
endfunction

// correctionField values whose update carries across 16-bit words
function automatic logic [63:0] tc_corr_pattern(int n);
  case (n % 6)
    0: return {32'd0, 16'd0, 16'($urandom)};
    1: return {32'd0, 16'hFFFF, 16'($urandom)};
    2: return {16'd0, 32'hFFFF_FFFF, 16'($urandom)};
    3: return {48'hFFFF_FFFF_FFFF, 16'($urandom)};
    4: return {36'h7_FFFF_FFFF, 28'($urandom)};
    default: return {$urandom, $urandom};
  endcase
endfunction

// Queue one transit frame on MAC TX of a port of instance 0
task automatic tc_send(int p, atw_bytes_t frame, bit fcs_bad, string label);
  atw_mac_frame f;
  atw_fine_t ingress;
  atw_tc_frame_t info;
  f = new();
  f.data = frame;
  if (fcs_bad) f.data[frame.size()-1] = frame[frame.size()-1] ^ 8'h81;
  f.transit = 1;
  ingress = inst[0].local_at(inst[0].cycle) - ns_to_fine(real'($urandom_range(150_000, 1_000)));
  f.ts = atw_ts_pack(atw_fine_to_ts(ingress));
  f.in_port = 0;
  tc_sent[p].push_back(f);
  tc_fcs_bad[p].push_back(fcs_bad);
  tc_label[p].push_back(label);
  info = atw_tc_classify(frame, tc_cfg[p]);
  if (info.edit) tc_expect_edited[p]++;
  if (info.edit && info.udp && info.csum != 0) tc_expect_csum[p]++;
  inst[0].mac_send(p, f);
endtask

// Build one transit message in a given encapsulation
function automatic atw_bytes_t tc_build(logic [3:0] msg_type, int kind, int tags, bit zero_csum,
                                        logic [63:0] corr, bit two_step);
  atw_msg_t msg;
  atw_frame_cfg_t cfg;
  atw_encap_e encap;
  atw_bytes_t frame;
  msg = atw_msg_default(msg_type);
  msg.src_id = {64'h00_1B_19_FF_FE_77_00_01, 16'd3};
  msg.seq = 16'(tc_serial++);
  msg.corr = corr;
  msg.flags[`ATW_FLAG_TWO_STEP] = (msg_type == `ATW_MSG_SYNC) && two_step;
  msg.origin = {48'd1_700_000_123, 32'($urandom_range(999_999_999))};
  if (kind == 0) encap = (tags == 0) ? ATW_ENC_L2 : (tags == 1) ? ATW_ENC_VLAN1 : ATW_ENC_VLAN2;
  else encap = (kind == 1) ? ATW_ENC_IPV4 : ATW_ENC_IPV6;
  cfg = atw_frame_default(encap);
  cfg.src_mac = TC_SRC_MAC;
  cfg.udp_zero_csum = zero_csum;
  frame = atw_frame_bytes(msg, cfg);
  if (kind != 0 && tags > 0) frame = tc_add_tags(frame, tags);
  return frame;
endfunction

// Every message, encapsulation and tag count, then the frames no rule edits
task automatic tc_round(int p);
  string kinds[3] = '{"layer 2", "IPv4", "IPv6"};
  logic [3:0] types[3] = '{`ATW_MSG_SYNC, `ATW_MSG_DELAY_REQ, `ATW_MSG_FOLLOW_UP};
  int n;
  n = 0;
  for (int kind = 0; kind < 3; kind++) begin
    for (int tags = 0; tags < 3; tags++) begin
      foreach (types[t]) begin
        atw_bytes_t frame;
        bit zero_csum;
        bit bad;
        zero_csum = (kind == 1) && (n % 4 == 1);
        bad = (n % 5 == 2);
        frame = tc_build(types[t], kind, tags, zero_csum, tc_corr_pattern(n), n[0]);
        tc_send(p, frame, bad,
                $sformatf("%s %s, %0d tags%s%s", kinds[kind], (types[t] == `ATW_MSG_SYNC) ? "Sync" :
                          (types[t] == `ATW_MSG_DELAY_REQ) ? "Delay_Req" : "Follow_Up", tags,
                          zero_csum ? ", zero UDP checksum" : "", bad ? ", bad FCS" : ""));
        n++;
      end
    end
  end

  // Frames outside the edit rules
  begin
    atw_bytes_t frame;
    atw_frame_cfg_t cfg;
    atw_msg_t msg;
    frame = tc_build(`ATW_MSG_SYNC, 1, 0, 0, tc_corr_pattern(n), 0);
    tc_send(p, tc_ipv4_options(frame), 0, "IPv4 Sync with IHL 6");
    msg = atw_msg_default(`ATW_MSG_SYNC);
    msg.version = 4'd1;
    cfg = atw_frame_default(ATW_ENC_IPV6);
    cfg.src_mac = TC_SRC_MAC;
    tc_send(p, atw_frame_bytes(msg, cfg), 0, "IPv6 Sync with versionPTP 1");
    msg = atw_msg_default(`ATW_MSG_SYNC);
    cfg = atw_frame_default(ATW_ENC_IPV4);
    cfg.src_mac = TC_SRC_MAC;
    cfg.auto_addr = 0;
    cfg.udp_port = `ATW_UDP_GENERAL;
    tc_send(p, atw_frame_bytes(msg, cfg), 0, "IPv4 Sync to UDP port 320");
  end

  // Messages of no enabled domain are given a ratio of 1
  begin
    atw_frame_cfg_t cfg;
    atw_msg_t msg;
    msg = atw_msg_default(`ATW_MSG_SYNC);
    msg.domain_num = 8'd5;
    msg.corr = tc_corr_pattern(n + 1);
    cfg = atw_frame_default(ATW_ENC_IPV4);
    cfg.src_mac = TC_SRC_MAC;
    tc_send(p, atw_frame_bytes(msg, cfg), 0, "IPv4 Sync of domainNumber 5");
    msg = atw_msg_default(`ATW_MSG_DELAY_REQ);
    msg.major_sdo = 4'd3;
    msg.corr = tc_corr_pattern(n + 2);
    cfg = atw_frame_default(ATW_ENC_IPV6);
    cfg.src_mac = TC_SRC_MAC;
    tc_send(p, atw_frame_bytes(msg, cfg), 0, "IPv6 Delay_Req of majorSdoId 3");
  end
endtask

task automatic test_tc_transit();
  localparam int P = 1;
  logic [31:0] edited;
  logic [31:0] csum_updated;
  logic [31:0] skipped;
  start_watchdog(3_000_000);
  hops = 1;
  onestep_clear_counts();
  tc_checked = 0;
  tc_edited = 0;
  tc_unchanged = 0;
  tc_failed = 0;
  tc_serial = 0;
  build_line(1, 100.0);
  gm.osc.set_freq_ppm(60.0);
  inst[0].osc.set_freq_ppm(-60.0);
  power_up(1);
  configure(0);
  inst[0].transit_src_mac = TC_SRC_MAC;
  fork
    onestep_monitor(0);
  join_none
  gm.run();
  partner.run();

  // Wait for peer delay on port 0 and a rateRatio in domain 0
  wait_ns(8.0 * PDELAY_NS);
  $display("tc_transit: %0d peer delay results on port 0, %0d Syncs accepted by the model",
           inst[0].pd_hist[0].size(),
           inst[0].accepted.exists(8'd0) ? inst[0].accepted[8'd0].num() : 0);
  if (inst[0].pd_hist[0].size() == 0) inst[0].error("port 0 published no peer delay");

  // One round per TC_CFG value, counters cleared before each
  for (int cfg = 0; cfg < 4; cfg++) begin
    int before_edited;
    int before_checked;
    tc_cfg[P] = 2'(cfg);
    apb_write(0, PORT_REG(P, TC_CFG), cfg);
    apb_expect(0, PORT_REG(P, TC_CFG), cfg, "TC_CFG");
    apb_write(0, PORT_REG(P, TC_EDITED), 0);
    apb_write(0, PORT_REG(P, TC_CSUM_UPDATED), 0);
    apb_write(0, PORT_REG(P, TC_EDIT_SKIPPED), 0);
    tc_expect_edited[P] = 0;
    tc_expect_csum[P] = 0;
    before_edited = tc_edited;
    before_checked = tc_checked;
    $display("tc_transit: TC_CFG %0d (end-to-end %0d, peer-to-peer %0d)", cfg, cfg & 1, cfg >> 1);
    tc_round(P);
    wait_mac_idle(0, P, 2.0e6);
    wait_ns(5000.0);
    apb_read(0, PORT_REG(P, TC_EDITED), edited);
    apb_read(0, PORT_REG(P, TC_CSUM_UPDATED), csum_updated);
    apb_read(0, PORT_REG(P, TC_EDIT_SKIPPED), skipped);
    $display("tc_transit: TC_CFG %0d, %0d frames checked, %0d edited; EDITED %0d (model %0d), CSUM_UPDATED %0d (model %0d), EDIT_SKIPPED %0d",
             cfg, tc_checked - before_checked, tc_edited - before_edited, edited, tc_expect_edited[P],
             csum_updated, tc_expect_csum[P], skipped);
    if (tc_sent[P].size() != 0) inst[0].error($sformatf("%0d transit frames did not leave port %0d", tc_sent[P].size(), P));
    if (edited != tc_expect_edited[P]) inst[0].error($sformatf("EDITED %0d, model %0d", edited, tc_expect_edited[P]));
    if (csum_updated != tc_expect_csum[P]) inst[0].error($sformatf("CSUM_UPDATED %0d, model %0d", csum_updated, tc_expect_csum[P]));
    if (skipped != 0) inst[0].error($sformatf("EDIT_SKIPPED %0d", skipped));
  end
  $display("tc_transit: %0d transit frames checked, %0d edited, %0d unchanged, %0d failed", tc_checked,
           tc_edited, tc_unchanged, tc_failed);
  if (tc_edited < 40) inst[0].error($sformatf("only %0d edited transit frames checked", tc_edited));
  finish(1);
endtask
