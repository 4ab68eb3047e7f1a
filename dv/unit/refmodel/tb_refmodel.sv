// Reference model self-test

`include "atw_defs.vh"

module tb_refmodel;

  import atw_ref_pkg::*;
  import atw_pcap_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  int cycles = 0;
  int checks = 0;
  int errors = 0;
  int seed = 1;

  always #5 clk = ~clk;

  // Fail a run that stops making progress
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR: %s", what);
    end
  endtask

  function automatic atw_bytes_t bytes_of_string(string text);
    atw_bytes_t q;
    for (int i = 0; i < text.len(); i++) q.push_back(text[i]);
    return q;
  endfunction

  function automatic atw_bytes_t bytes_of_hex(string text);
    atw_bytes_t q;
    logic [7:0] value;
    for (int i = 0; i + 1 < text.len(); i += 2) begin
      void'($sscanf(text.substr(i, i + 1), "%h", value));
      q.push_back(value);
    end
    return q;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  // Split at whole seconds to keep every real-to-integer conversion in 64 bits
  function automatic real fine_to_real_ns(atw_fine_t fine);
    atw_fine_t sec;
    atw_fine_t rest;
    sec = atw_floor_div(fine, ATW_FINE_PER_SEC);
    rest = fine - sec * ATW_FINE_PER_SEC;
    return real'(longint'(sec)) * 1.0e9 + real'(longint'(rest)) / 4294967296.0;
  endfunction

  function automatic atw_fine_t ns_to_fine(real ns);
    real sec;
    sec = $floor(ns / 1.0e9);
    return atw_fine_t'(longint'(sec)) * ATW_FINE_PER_SEC +
           atw_fine_t'(longint'((ns - sec * 1.0e9) * 4294967296.0));
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // CRC and checksums
  task automatic test_checksums();
    atw_bytes_t data;
    atw_bytes_t frame;
    logic [15:0] sum;
    $display("checksums: CRC-32 check value, FCS residue, IPv4 header");

    // Check value of the CRC-32 catalogue
    check(atw_crc32(bytes_of_string("123456789")) == 32'hCBF4_3926, "CRC-32 of 123456789");
    check(atw_crc32(bytes_of_string("")) == 32'h0000_0000, "CRC-32 of nothing");

    // A frame with its FCS leaves the CRC register at the 802.3 residue
    data = bytes_of_hex("0180c200000e0200000000018f7000");
    frame = atw_fcs_append(data);
    check(frame.size() == data.size() + 4, "FCS appends four bytes");
    check(~atw_crc32(frame) == 32'hDEBB_20E3, "residue over frame and FCS");
    check(atw_fcs_ok(frame), "FCS good");
    frame[3] ^= 8'h01;
    check(!atw_fcs_ok(frame), "FCS bad after a bit flip");

    // IPv4 header with a checksum worked by hand (0xB861)
    data = bytes_of_hex("450000730000400040110000c0a80001c0a800c7");
    check(atw_ipv4_header_csum(data, 0) == 16'hB861, "IPv4 header checksum");
    data[10] = 8'hB8;
    data[11] = 8'h61;
    check(atw_ones_sum(data, 0, 20) == 16'hFFFF, "IPv4 header sums to all ones");

    // Odd-length ones' complement sum pads with zero
    data = bytes_of_hex("0102030405");
    sum = atw_ones_sum(data, 0, 5);
    check(sum == 16'h0906, $sformatf("odd-length sum %h", sum));
  endtask

  function automatic atw_msg_t random_msg(logic [3:0] msg_type);
    atw_msg_t msg;
    msg = atw_msg_default(msg_type);
    msg.domain_num = $urandom_range(0, 127);
    msg.minor_sdo = $urandom_range(0, 3);
    msg.flags = $urandom();
    msg.corr = random64();
    msg.src_id = {random64(), 16'($urandom())};
    msg.seq = $urandom();
    msg.log_int = $urandom();
    if (msg_type != `ATW_MSG_SIGNALING) begin
      msg.origin = {16'($urandom()), $urandom(), 32'($urandom_range(0, 999_999_999))};
    end
    if (msg_type == `ATW_MSG_PDELAY_RESP || msg_type == `ATW_MSG_PDELAY_RFU) begin
      msg.req_id = {random64(), 16'($urandom())};
    end
    if (msg.fu_tlv || msg_type == `ATW_MSG_SYNC) begin
      msg.fu_tlv = (msg_type == `ATW_MSG_FOLLOW_UP) || ($urandom_range(0, 1) == 1);
      if (msg.fu_tlv) begin
        msg.csro = $urandom();
        msg.gm_tbi = $urandom();
        msg.gm_phase = {$urandom(), random64()};
        msg.gm_freq = $urandom();
      end
    end
    if (msg_type == `ATW_MSG_ANNOUNCE) begin
      msg.utc_offset = $urandom();
      msg.prio1 = $urandom();
      msg.quality = $urandom();
      msg.prio2 = $urandom();
      msg.gm_id = random64();
      msg.steps = $urandom();
      msg.time_source = $urandom();
      msg.trace_len = $urandom_range(0, 64);
      for (int i = 0; i < msg.trace_len; i++) msg.trace[i] = random64();
    end
    if (msg_type == `ATW_MSG_SIGNALING) begin
      msg.target_id = {random64(), 16'($urandom())};
      msg.sig_subtype = ($urandom_range(0, 1) == 1) ? `ATW_ORG_SUB_GPTP_CAP : `ATW_ORG_SUB_MSG_INT;
      msg.sig_int0 = $urandom();
      msg.sig_flags = $urandom();
      if (msg.sig_subtype == `ATW_ORG_SUB_MSG_INT) begin
        msg.sig_int1 = $urandom();
        msg.sig_int2 = $urandom();
      end
    end
    return msg;
  endfunction

  // Build and parse every message in every encapsulation
  task automatic test_round_trip();
    logic [3:0] types[7] = '{`ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP, `ATW_MSG_PDELAY_REQ,
                             `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU, `ATW_MSG_ANNOUNCE,
                             `ATW_MSG_SIGNALING};
    int lengths[7] = '{44, 76, 54, 54, 54, 68, 60};
    atw_encap_e encaps[5] = '{ATW_ENC_L2, ATW_ENC_VLAN1, ATW_ENC_VLAN2, ATW_ENC_IPV4,
                              ATW_ENC_IPV6};
    int header_sizes[5] = '{14, 18, 22, 42, 62};
    atw_msg_t msg;
    atw_msg_t sent;
    atw_parsed_t parsed;
    atw_bytes_t frame;
    atw_frame_cfg_t cfg;
    string why;
    $display("round trip: 7 message types x 5 encapsulations x 20 draws");

    // Natural lengths
    foreach (types[t]) begin
      msg = atw_msg_default(types[t]);
      check(atw_msg_bytes(msg).size() == lengths[t],
            $sformatf("type %h builds %0d bytes", types[t], atw_msg_bytes(msg).size()));
      check(atw_msg_length(msg) == lengths[t], $sformatf("type %h length", types[t]));
    end
    check(`ATW_LEN_SYNC_2STEP == 44 && `ATW_LEN_FOLLOW_UP == 76 && `ATW_LEN_PDELAY == 54 &&
          `ATW_LEN_SIGNALING == 60, "length macros");

    foreach (encaps[e]) begin
      foreach (types[t]) begin
        for (int draw = 0; draw < 20; draw++) begin
          msg = random_msg(types[t]);
          cfg = atw_frame_default(encaps[e]);
          frame = atw_frame_bytes(msg, cfg);
          sent = msg;
          sent.length = atw_msg_length(msg);
          parsed = atw_parse(frame);
          check(parsed.is_ptp && parsed.fcs_ok, $sformatf("encap %s type %h parses",
                                                          encaps[e].name(), types[t]));
          check(parsed.encap == encaps[e], $sformatf("encap %s seen as %s", encaps[e].name(),
                                                     parsed.encap.name()));
          check(parsed.ptp_offset == header_sizes[e], $sformatf("encap %s offset %0d",
                                                              encaps[e].name(), parsed.ptp_offset));
          check(frame.size() >= 64, "frame padded to 64 bytes");
          check(frame.size() == ((header_sizes[e] + sent.length + 4 < 64) ? 64 :
                                 header_sizes[e] + sent.length + 4), "frame size");
          if (encaps[e] == ATW_ENC_IPV4 || encaps[e] == ATW_ENC_IPV6) begin
            check(parsed.ip_csum_ok && parsed.udp_csum_ok, "IP and UDP checksums good");
            check(parsed.udp_port == (types[t] < 8 ? 319 : 320), "UDP port by message class");
            check(parsed.ptp_avail == sent.length, "UDP payload is the message");
          end else begin
            check(parsed.ptp_avail >= sent.length, "message fits the frame");
            check(parsed.dst_mac == `ATW_PTP_DA, "802.1AS destination");
          end
          check(atw_msg_equal(sent, parsed.msg, why), $sformatf("encap %s type %h field %s",
                                                               encaps[e].name(), types[t], why));
        end
      end
    end

    // Corrupting one UDP payload byte breaks the UDP checksum only
    msg = random_msg(`ATW_MSG_SYNC);
    frame = atw_frame_bytes(msg, atw_frame_default(ATW_ENC_IPV6));
    frame[70] ^= 8'h10;
    frame = atw_fcs_append(frame[0:frame.size()-5]);
    parsed = atw_parse(frame);
    check(parsed.fcs_ok && !parsed.udp_csum_ok, "UDP checksum catches a payload change");
  endtask

  // Ingress check order on hand-made frames
  task automatic test_rx_check();
    atw_rx_cfg_t cfg;
    atw_msg_t msg;
    atw_bytes_t frame;
    atw_bytes_t cut;
    atw_frame_cfg_t l2;
    $display("ingress checks: one frame per reason");
    cfg = atw_rx_cfg_default();
    cfg.enable[0] = 1;
    l2 = atw_frame_default(ATW_ENC_L2);

    msg = atw_msg_default(`ATW_MSG_SYNC);
    frame = atw_frame_bytes(msg, l2);
    check(atw_rx_check(frame, 0, cfg) == ATW_RX_OK, "good Sync accepted");
    check(atw_rx_check(frame, 1, cfg) == ATW_RX_FCS, "err beat counted as FCS");
    frame[20] ^= 8'h01;
    check(atw_rx_check(frame, 0, cfg) == ATW_RX_FCS, "bad FCS");

    frame = atw_frame_bytes(msg, l2);
    cut = frame[0:14+20-1];
    cut = atw_fcs_append(cut);
    check(atw_rx_check(cut, 0, cfg) == ATW_RX_TRUNCATED, "header cut");

    msg.length = 200;
    check(atw_rx_check(atw_frame_bytes(msg, l2), 0, cfg) == ATW_RX_LENGTH, "length beyond");
    msg.length = 0;
    msg.version = 3;
    check(atw_rx_check(atw_frame_bytes(msg, l2), 0, cfg) == ATW_RX_VERSION, "version 3");
    msg.version = 2;
    msg.domain_num = 9;
    check(atw_rx_check(atw_frame_bytes(msg, l2), 0, cfg) == ATW_RX_DOMAIN, "domain 9");
    msg.domain_num = 0;
    msg.major_sdo = 4'h3;
    check(atw_rx_check(atw_frame_bytes(msg, l2), 0, cfg) == ATW_RX_SDO, "majorSdoId 3");

    msg.major_sdo = `ATW_SDO_GPTP;
    msg.type_specific = 32'h0000_0100;
    check(atw_rx_check(atw_frame_bytes(msg, l2), 0, cfg) == ATW_RX_RESERVED,
          "messageTypeSpecific set");
    msg.type_specific = 0;
    msg.msg_type = `ATW_MSG_DELAY_REQ;
    check(atw_rx_check(atw_frame_bytes(msg, l2), 0, cfg) == ATW_RX_TYPE, "Delay_Req over L2");
    check(atw_rx_check(atw_frame_bytes(msg, atw_frame_default(ATW_ENC_IPV4)), 0, cfg) ==
          ATW_RX_OK, "Delay_Req over UDP");
    msg = atw_msg_default(`ATW_MSG_FOLLOW_UP);
    msg.fu_tlv = 0;
    check(atw_rx_check(atw_frame_bytes(msg, l2), 0, cfg) == ATW_RX_LENGTH,
          "Follow_Up without its TLV is short");

    // Counter increments follow the register order
    begin
      int deltas[ATW_RX_COUNTERS];
      atw_rx_deltas(ATW_RX_LENGTH, deltas);
      check(deltas == '{1, 1, 0, 0, 0, 0, 0, 1, 0, 0, 0} &&
            atw_rx_counter_name(7) == "RX_ERR_LENGTH", "LENGTH counts in RX_ERR_LENGTH");
      atw_rx_deltas(ATW_RX_RESERVED, deltas);
      check(deltas[10] == 1 && atw_rx_counter_name(10) == "RX_ERR_RESERVED", "RESERVED counter");
      atw_rx_deltas(ATW_RX_OK, deltas);
      check(deltas == '{1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0}, "good frame counters");
      atw_rx_deltas(ATW_RX_NOT_PTP, deltas);
      check(deltas == '{1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0}, "other frame counters");
    end

    // CMLDS does not use the domain table
    msg = atw_msg_default(`ATW_MSG_PDELAY_REQ);
    cfg.enable[0] = 0;
    check(atw_rx_check(atw_frame_bytes(msg, l2), 0, cfg) == ATW_RX_OK, "CMLDS with no domain");
    msg.domain_num = 5;
    check(atw_rx_check(atw_frame_bytes(msg, l2), 0, cfg) == ATW_RX_DOMAIN, "CMLDS in domain 5");
    msg.domain_num = 0;
    msg.origin = 80'h1;
    check(atw_rx_check(atw_frame_bytes(msg, l2), 0, cfg) == ATW_RX_RESERVED,
          "Pdelay_Req reserved bytes");
    cfg.enable[0] = 1;

    frame = atw_frame_bytes(msg, l2);
    frame[12] = 8'h08;
    frame[13] = 8'h06;
    check(atw_rx_check(atw_fcs_append(frame[0:frame.size()-5]), 0, cfg) == ATW_RX_NOT_PTP,
          "ARP is not PTP");
  endtask

  // Corpus labels against the ingress check model
  task automatic test_corpus();
    atw_corpus_entry_t entries[$];
    atw_rx_cfg_t cfg;
    atw_rx_reason_e seen;
    string path;
    int count;
    path = "dv/tests/cases/corpus.hex";
    void'($value$plusargs("CORPUS=%s", path));
    path = atw_find_file(path);
    count = atw_corpus_read(path, entries, cfg);
    $display("corpus: %0d frames from %s", count, path);
    check(count > 0, $sformatf("corpus %s readable", path));

    // The committed corpus must match its generator
    check($system({"/usr/bin/python3 ", atw_find_file("dv/scripts/gen_corpus.py"), " --check"}) == 0,
          "corpus is up to date with gen_corpus.py");
    foreach (entries[i]) begin
      seen = atw_rx_check(entries[i].frame, entries[i].err, cfg);
      check(seen == entries[i].reason, $sformatf("corpus %s labelled %s, model says %s",
                                                 entries[i].name,
                                                 atw_rx_reason_name(entries[i].reason),
                                                 atw_rx_reason_name(seen)));
    end
  endtask

  // Clock format identities
  task automatic test_clock_formats();
    atw_time_t a;
    atw_time_t b;
    atw_time_t c;
    atw_ts_t ts;
    atw_offset_t offset;
    atw_fine_t fine;
    atw_ivl_t ivl;
    $display("clock formats: conversions, add, subtract, compare, offsets");

    // Nanosecond rollover carries into seconds
    a = '{sec: 48'd7, ns: 30'd999_999_999, frac: 32'hC000_0000};
    c = atw_time_add(a, 64'sd32768);
    check(c.sec == 8 && c.ns == 0 && c.frac == 32'h4000_0000, "rollover 0.75 + 0.5 ns");
    c = atw_time_add(c, -64'sd32768);
    check(c == a, "add then subtract");
    check(atw_time_cmp(a, c) == 0 && atw_time_cmp(atw_time_add(a, 1), a) == 1 &&
          atw_time_cmp(a, atw_time_add(a, 1)) == -1, "compare");

    // Offsets with signed seconds keep nanoseconds in range
    a = '{sec: 48'd100, ns: 30'd250, frac: 32'd0};
    b = '{sec: 48'd101, ns: 30'd500, frac: 32'h8000_0000};
    offset = atw_offset_sub(a, b);
    check(offset.sec == -48'sd2 && offset.ns == 30'd999_999_749 && offset.frac == 32'h8000_0000,
          $sformatf("offset -1.00000025 s is %0d s %0d ns %h", offset.sec, offset.ns,
                    offset.frac));
    check(atw_offset_to_fine(offset) == atw_time_sub(a, b), "offset round trip");
    check(atw_offset_unpack(atw_offset_pack(offset)) == offset, "offset pack");
    offset = atw_offset_sub(b, a);
    check(offset.sec == 48'sd1 && offset.ns == 30'd250 && offset.frac == 32'h8000_0000,
          "positive offset");

    // Offset from the PTP timescale to a clock near zero
    a = '{sec: 48'd3, ns: 30'd0, frac: 32'd0};
    b = '{sec: 48'd1_700_000_000, ns: 30'd123, frac: 32'd0};
    offset = atw_offset_sub(a, b);
    check(offset.sec == -48'sd1_699_999_998 && offset.ns == 30'd999_999_877, "large offset");

    // Interval conversions floor toward minus infinity
    fine = -(atw_fine_t'(1) <<< 15);
    check(atw_fine_to_ivl(fine) == -1, "floor of -0.5 LSB");
    check(atw_fine_to_ivl(atw_ivl_to_fine(-64'sd12345)) == -64'sd12345, "interval round trip");

    // Random round trips
    for (int i = 0; i < 200; i++) begin
      a.sec = random64();
      a.ns = $urandom_range(0, 999_999_999);
      a.frac = $urandom();
      check(atw_fine_to_time(atw_time_to_fine(a)) == a, "time round trip");
      check(atw_time_unpack(atw_time_pack(a)) == a, "time pack");
      ts = atw_fine_to_ts(atw_time_to_fine(a));
      check(ts.sec == a.sec && ts.ns == a.ns && ts.frac == a.frac[31:16], "timestamp floor");
      check(atw_ts_unpack(atw_ts_pack(ts)) == ts, "timestamp pack");
      ivl = $signed(random64()) >>> 20;
      b = atw_time_add(a, ivl);
      if (a.sec > 48'd1000 && ~a.sec > 48'd1000) begin
        check(atw_fine_to_ivl(atw_time_sub(b, a)) == ivl, "add then subtract interval");
      end
    end
  endtask

  // Timestamp rule worked by hand
  task automatic test_timestamps();
    atw_time_t t;
    atw_ts_t ts;
    $display("timestamps: ingress, Sync with asymmetry, egress");
    t = '{sec: 48'd5, ns: 30'd100, frac: 32'h8000_0000};

    // 100.5 - 10 - 3 x 0.78125 = 88.15625 ns
    ts = atw_ts_ingress(t, 64'sd10 <<< 16, 3, 0);
    check(ts.sec == 5 && ts.ns == 88 && ts.frac == 16'd10240,
          $sformatf("ingress %0d.%0d frac %0d", ts.sec, ts.ns, ts.frac));

    // Asymmetry 20 ns moves it to 68.15625 ns
    ts = atw_ts_ingress(t, 64'sd10 <<< 16, 3, 64'sd20 <<< 16);
    check(ts.ns == 68 && ts.frac == 16'd10240, "Sync ingress with asymmetry");

    // 100.5 + 40 + 15 x 0.78125 = 152.21875 ns
    ts = atw_ts_egress(t, 64'sd40 <<< 16, 15);
    check(ts.ns == 152 && ts.frac == 16'd14336, $sformatf("egress %0d frac %0d", ts.ns, ts.frac));

    // Ingress across a second boundary
    t = '{sec: 48'd6, ns: 30'd1, frac: 32'h0000_0001};
    ts = atw_ts_ingress(t, 64'sd2 <<< 16, 0, 0);
    check(ts.sec == 5 && ts.ns == 999_999_999 && ts.frac == 16'd0, "ingress borrows a second");
  endtask

  // Rate arithmetic against doubles
  task automatic test_rates();
    int a;
    int b;
    int product;
    atw_ivl_t ivl;
    real expected;
    $display("rates: epsilon conversions, apply, compose");
    check(atw_eps_from_real(1.0 + 100e-6) == 219902326, "epsilon of +100 ppm");
    check(atw_ratio_real(0) == 1.0, "epsilon 0");
    check(atw_rate_apply(64'sd1000, 0) == 1000, "apply ratio 1");
    check(atw_rate_apply(64'sd1 <<< 41, 1) == (64'sd1 <<< 41) + 1, "apply one LSB");
    check(atw_rate_apply(-64'sd1000, 1) == -64'sd1001, "apply floors negative");

    // Multiplier operand cut to 48 bits, worked by hand
    check(atw_rate_term(64'sd1 <<< 47, 1) == -64'sd64, "operand bit 47 is the sign");
    check(atw_rate_term((64'sd1 <<< 48) + (64'sd5 <<< 41), 1) == 5, "operand bits above 47 dropped");
    check(atw_rate_apply(64'sd1 <<< 47, 1) == (64'sd1 <<< 47) - 64, "apply with a wrapped operand");

    // Times floored to 2^-16 ns before they are subtracted
    check(atw_ivl_between(128'sd5 <<< 14, 128'sd3 <<< 14) == 1, "1.25 - 0.75 LSB gives 1 LSB");
    check(atw_ivl_between(128'sd3 <<< 14, 128'sd5 <<< 14) == -1, "0.75 - 1.25 LSB gives -1 LSB");
    for (int i = 0; i < 200; i++) begin
      a = $signed($urandom_range(0, 439804651)) - 219902325;
      b = $signed($urandom_range(0, 439804651)) - 219902325;
      product = atw_rate_compose(a, b);
      expected = (atw_ratio_real(a) * atw_ratio_real(b) - 1.0) * 2.0 ** 41;
      check(abs_real(real'(product) - expected) <= 1.0,
            $sformatf("compose %0d %0d = %0d, double %f", a, b, product, expected));
      ivl = $signed(random64()) >>> 24;
      expected = real'(ivl) * atw_ratio_real(a);
      check(abs_real(real'(atw_rate_apply(ivl, a)) - expected) <= 1.0 + abs_real(expected) * 1e-15,
            "apply against double");
    end
  endtask

  // Peer delay example worked in double precision
  task automatic test_pdelay();
    real link_ns;
    real ppm;
    real turnaround_ns;
    real t1_ns[8];
    real t2_ns[8];
    real t3_ns[8];
    real t4_ns[8];
    real expected_ratio;
    real expected_delay;
    real exact;
    atw_nrr_window window;
    atw_pd_port port;
    atw_ivl_t delay;
    atw_ivl_t published;
    int eps;
    bit ok;
    $display("pdelay: exchanges with the responder at +50 ppm, link 500 ns");

    // Initiator times in its own ns, responder clock runs 50 ppm fast
    // with an offset of 3.7 s
    link_ns = 500.0;
    ppm = 50.0;
    turnaround_ns = 10000.0;
    for (int n = 0; n < 8; n++) begin
      t1_ns[n] = 1.0e9 + n * 125.0e6;
      t2_ns[n] = 3.7e9 + (t1_ns[n] + link_ns) * (1.0 + ppm * 1e-6);
      t3_ns[n] = t2_ns[n] + turnaround_ns;
      t4_ns[n] = t1_ns[n] + 2.0 * link_ns + turnaround_ns / (1.0 + ppm * 1e-6);
    end

    // Divider rule against the exact quotient
    expected_ratio = (t3_ns[3] - t3_ns[0]) / (t4_ns[3] - t4_ns[0]);
    eps = atw_nrr_eps(ns_to_fine(t3_ns[0]), ns_to_fine(t4_ns[0]), ns_to_fine(t3_ns[3]),
                      ns_to_fine(t4_ns[3]));
    check(abs_real(atw_ratio_real(eps) - expected_ratio) < 2e-12,
          $sformatf("neighborRateRatio %.12f, double %.12f", atw_ratio_real(eps), expected_ratio));
    check(abs_real(atw_ratio_real(eps) - 1.00005) < 1e-9, "ratio is 1 + 50 ppm");
    ok = atw_nrr_eps_check(64'sd1_000_000 <<< 16, 64'sd999_999 <<< 16, eps);
    exact = 1.0 / 999_999.0 * 2.0 ** 41;
    check(ok && abs_real(real'(eps) - exact) < 2.0, $sformatf("10^6 / (10^6 - 1) gives %0d, exact %f", eps,
                                                              exact));
    check(!atw_nrr_eps_check(64'sd1_000, 64'sd255, eps), "dt4 below 2^8 is refused");
    check(!atw_nrr_eps_check(64'sd2 <<< 46, 64'sd1 <<< 40, eps), "dt3 - dt4 of 2^46 is refused");
    check(!atw_nrr_eps_check(64'sd3 <<< 30, 64'sd1 <<< 30, eps), "quotient beyond 32 bits refused");

    // Published results: reference at exchange 0, ratio from exchange 1 on
    port = new(4, 100, 4);
    for (int n = 0; n < 6; n++) begin
      check(port.exchange(ns_to_fine(t1_ns[n]), ns_to_fine(t2_ns[n]), ns_to_fine(t3_ns[n]),
                          ns_to_fine(t4_ns[n])), $sformatf("exchange %0d published", n));
      check(port.ratio_valid == (n >= 1), $sformatf("ratio valid after exchange %0d", n));
      if (n == 3) begin
        check(port.eps == atw_nrr_eps(ns_to_fine(t3_ns[0]), ns_to_fine(t4_ns[0]),
                                      ns_to_fine(t3_ns[3]), ns_to_fine(t4_ns[3])),
              "exchange 3 measured against exchange 0");
      end
    end
    check(port.t3_reference == ns_to_fine(t3_ns[4]) && port.k == 1,
          "exchange 4 became the reference");
    check(port.eps == atw_nrr_eps(ns_to_fine(t3_ns[4]), ns_to_fine(t4_ns[4]),
                                  ns_to_fine(t3_ns[5]), ns_to_fine(t4_ns[5])),
          "exchange 5 measured against exchange 4");

    // meanLinkDelay against doubles
    expected_delay = ((t4_ns[5] - t1_ns[5]) * expected_ratio - (t3_ns[5] - t2_ns[5])) / 2.0;
    check(abs_real(real'(port.delay) / 65536.0 - expected_delay) < 0.001,
          $sformatf("meanLinkDelay %f ns, double %f ns", real'(port.delay) / 65536.0,
                    expected_delay));
    check(abs_real(real'(port.delay) / 65536.0 - link_ns * (1.0 + ppm * 1e-6)) < 0.01,
          "meanLinkDelay in responder time");
    delay = atw_mean_link_delay(64'sd0, 64'sd0, 64'sd7 <<< 32, 64'sd12 <<< 32, 0);
    check(delay == (64'sd5 <<< 16) >>> 1, "(12 - 0 - (7 - 0)) / 2 = 2.5 ns");
    delay = atw_mean_link_delay(64'sd0, 64'sd0, 64'sd0, 64'sd1 <<< 16, 0);
    check(delay == 0, "half an LSB floors to 0");

    // Outlier gate: three rejected, the fourth published
    published = port.delay;
    for (int n = 0; n < 4; n++) begin
      ok = port.exchange(ns_to_fine(t1_ns[6]), ns_to_fine(t2_ns[6]), ns_to_fine(t3_ns[6]),
                         ns_to_fine(t4_ns[6] + 400.0));
      check(ok == (n == 3), $sformatf("outlier %0d %s", n + 1, ok ? "published" : "rejected"));
      if (n < 3) check(port.delay == published, "rejected outlier leaves the delay");
    end
    check(port.outliers == 4 && port.delay > published, "gate re-seeded by the fourth outlier");

    // Sliding window estimate used by the link models
    window = new(2);
    for (int n = 0; n < 4; n++) window.push(ns_to_fine(t3_ns[n]), ns_to_fine(t4_ns[n]));
    check(window.t3_queue.size() == 2 && window.t3_queue[0] == ns_to_fine(t3_ns[2]),
          "window drops the oldest");
    window.clear();
    window.push(ns_to_fine(t3_ns[0]), ns_to_fine(t4_ns[0]));
    check(window.eps() == 0, "window of one");
  endtask

  // Sync arithmetic against doubles
  task automatic test_sync();
    atw_fine_t t;
    atw_fine_t upstream;
    atw_fine_t egress;
    atw_fine_t origin;
    atw_fine_t dom_ingress;
    atw_ivl_t delay;
    atw_ivl_t corr;
    atw_offset_t offset;
    int nrr;
    int csro;
    int rr;
    real expected;
    $display("sync: upstreamTxTime, rateRatio, offset sample, relayed correction");
    nrr = atw_eps_from_real(1.0 + 30e-6);
    csro = atw_eps_from_real(1.0 - 12e-6);
    rr = atw_rate_ratio(csro, nrr);
    expected = (1.0 - 12e-6) * (1.0 + 30e-6);
    check(abs_real(atw_ratio_real(rr) - expected) < 1e-12, "rateRatio composition");

    // upstreamTxTime = t - 800 ns / (1 + 30 ppm)
    t = ns_to_fine(5.0e9 + 1234.5);
    delay = 64'sd800 <<< 16;
    upstream = atw_upstream_tx_time(t, delay, nrr);
    expected = 1234.5 - 800.0 / (1.0 + 30e-6);
    check(abs_real(fine_to_real_ns(upstream - ns_to_fine(5.0e9)) - expected) < 2e-5,
          $sformatf("upstreamTxTime %f ns, double %f ns",
                    fine_to_real_ns(upstream - ns_to_fine(5.0e9)), expected));

    // Relay 30 us later
    egress = t + ns_to_fine(30000.0);
    corr = atw_relay_corr(64'sd5 <<< 16, rr, egress, upstream);
    expected = 5.0 + (1.0 - 12e-6) * (1.0 + 30e-6) * (30000.0 + 800.0 / (1.0 + 30e-6));
    check(abs_real(real'(corr) / 65536.0 - expected) < 2e-5,
          $sformatf("relayed correction %f ns, double %f ns", real'(corr) / 65536.0, expected));
    check(atw_relay_corr_spec(64'sd5 <<< 16, rr, nrr, delay, egress, t) == corr,
          "relay from ingress and D' equals relay from upstreamTxTime");

    // D' and the grandmaster link delay on exact values
    check(atw_link_local(64'sd1 <<< 41, 1) == (64'sd1 <<< 41) - 1, "D' of one epsilon step");
    check(atw_link_gm(64'sd1 <<< 41, -1) == (64'sd1 <<< 41) - 1, "D x c of minus one step");
    check(atw_link_local(-64'sd1, 1) == 0, "D' floors a negative product");

    // Offset sample of a domain clock 1.5 us ahead of the grandmaster
    origin = ns_to_fine(1.7e18);
    corr = 64'sd2000 <<< 16;
    dom_ingress = origin + ns_to_fine(2000.0 + 800.0 * (1.0 - 12e-6) + 1500.0);
    offset = atw_offset_sample(dom_ingress, origin, corr, delay, csro);
    check(offset.sec == 0 && offset.ns == 1500 && offset.frac < 32'h0010_0000 ||
          offset.sec == 0 && offset.ns == 1499 && offset.frac > 32'hFFF0_0000,
          $sformatf("offset sample %0d s %0d ns %h", offset.sec, offset.ns, offset.frac));

    // Samples refused for the origin nanoseconds or a 2^29 ns correction
    check(atw_sample_allowed({48'd5, 32'd999_999_999}, corr, delay, csro), "sample allowed");
    check(!atw_sample_allowed({48'd5, 32'd1_000_000_000}, corr, delay, csro),
          "origin nanoseconds of 10^9 refused");
    check(!atw_sample_allowed({48'd5, 32'd0}, (64'sd1 <<< 45) - delay, delay, 0),
          "corrections of 2^29 ns refused");
    check(atw_sample_allowed({48'd5, 32'd0}, (64'sd1 <<< 45) - delay - 1, delay, 0),
          "corrections just below 2^29 ns allowed");

    // A domain clock behind gives negative seconds
    dom_ingress = origin + ns_to_fine(2000.0 + 800.0 * (1.0 - 12e-6)) - ns_to_fine(2.0e9);
    offset = atw_offset_sample(dom_ingress, origin, corr, delay, csro);
    check(offset.sec == -48'sd2 || offset.sec == -48'sd3, "negative offset sample");
    check(abs_real(fine_to_real_ns(atw_offset_to_fine(offset)) + 2.0e9) < 0.01,
          "negative offset value");
  endtask

  function automatic atw_offset_t offset_of_ns(real ns);
    return atw_fine_to_offset(ns_to_fine(ns));
  endfunction

  // Servo model in closed loop and on hand-made sequences
  task automatic test_servo();
    atw_servo_model servo;
    atw_servo_result_e result;
    atw_offset_t offset;
    real offset_ns;
    real values[5] = '{5.0, 1.0, 4.0, 2.0, 3.0};
    real medians[5] = '{5.0, 1.0, 4.0, 2.0, 3.0};
    int ranks[5] = '{0, 1, 2, 3, 4};
    int cycles_per_interval;
    real nominal_adjust;
    int locked_at;
    $display("servo: step from 0 s, closed loop at +100 ppm, median, gate");

    // A clock at 3 s against a grandmaster at 1.7e9 s is stepped in one go
    servo = new();
    servo.set_enable(1);
    check(servo.state == `ATW_SERVO_ACQUIRE, "enable enters acquire");
    offset = atw_offset_sub('{sec: 48'd3, ns: 30'd0, frac: 32'd0},
                            '{sec: 48'd1_700_000_000, ns: 30'd250, frac: 32'd0});
    result = servo.sample(offset);
    check(result == ATW_SERVO_STEPPED, "large offset steps");
    check(servo.step_value == -atw_offset_to_fine(offset), "step value is the negated offset");

    // Closed loop: the clock runs 100 ppm fast, Sync every 2^-13 s
    servo = new();
    servo.set_enable(1);
    cycles_per_interval = 9766;
    offset_ns = 300.0;
    locked_at = -1;
    for (int n = 0; n < 400; n++) begin
      result = servo.sample(offset_of_ns(offset_ns));
      if (result == ATW_SERVO_STEPPED) offset_ns += fine_to_real_ns(servo.step_value);
      if (servo.state == `ATW_SERVO_LOCKED && locked_at < 0) locked_at = n;
      offset_ns += cycles_per_interval * (12.5 * 100e-6 + real'(servo.adjust) / 4294967296.0);
    end
    nominal_adjust = -12.5 * 100e-6 * 4294967296.0;
    $display("servo: locked after %0d samples, offset %f ns, adjust %0d (ideal %f)", locked_at,
             offset_ns, servo.adjust, nominal_adjust);
    check(locked_at > 0 && servo.state == `ATW_SERVO_LOCKED, "loop locks");
    check(abs_real(offset_ns) < 0.5, "offset settles below 0.5 ns");
    check(abs_real(real'(servo.adjust) - nominal_adjust) < 0.002 * abs_real(nominal_adjust),
          "adjust cancels the 100 ppm error");

    // Median of a filling window of five takes the lower middle entry
    servo = new();
    servo.configure(5, real'(32'h30000), real'(32'h8000), 1000, real'(32'h100_0000), 50, 0, 8, 8);
    servo.set_enable(1);
    medians = '{5.0, 1.0, 4.0, 2.0, 3.0};
    foreach (values[i]) begin
      void'(servo.sample(offset_of_ns(values[i])));
      check(abs_real(servo.median_e / 65536.0 - medians[i]) < 1e-6,
            $sformatf("median after %0d samples is %f", i + 1, servo.median_e / 65536.0));
    end

    // Gate rejects outliers once locked and trips after the limit
    servo = new();
    servo.configure(1, real'(32'h30000), real'(32'h8000), 1000, real'(32'h100_0000), 50, 100, 2,
                    3);
    servo.set_enable(1);
    for (int n = 0; n < 2; n++) void'(servo.sample(offset_of_ns(1.0)));
    check(servo.state == `ATW_SERVO_LOCKED, "locked after LOCK_COUNT small samples");
    check(servo.sample(offset_of_ns(500.0)) == ATW_SERVO_REJECTED, "outlier rejected");
    check(servo.sample(offset_of_ns(-500.0)) == ATW_SERVO_REJECTED, "second outlier rejected");
    check(!servo.unusable, "not unusable below the limit");
    check(servo.sample(offset_of_ns(500.0)) == ATW_SERVO_REJECTED && servo.unusable &&
          servo.state == `ATW_SERVO_ACQUIRE, "third outlier trips the gate");
    check(servo.sample(offset_of_ns(500.0)) == ATW_SERVO_ADJUSTED && !servo.unusable,
          "acquire takes the sample without the gate");

    // Holdover on loss of sync, back to acquire on a fresh sample
    servo.set_loss_sync(1);
    check(servo.state == `ATW_SERVO_HOLDOVER, "holdover on PTSF-lossSync");
    check(servo.sample(offset_of_ns(1.0)) == ATW_SERVO_DROPPED, "dropped in holdover");
    servo.set_loss_sync(0);
    check(servo.sample(offset_of_ns(1.0)) == ATW_SERVO_ADJUSTED &&
          servo.state == `ATW_SERVO_ACQUIRE, "fresh sample leaves holdover");
    servo.set_enable(0);
    check(servo.state == `ATW_SERVO_FREE && servo.integrator == 0.0, "disable clears the loop");
  endtask

  // Run the capture check on a folder and return its exit status
  function automatic int run_pcap_check(string folder);
    string script;
    script = atw_find_file("dv/scripts/pcap_check.sh");
    return $system({script, " ", folder, " > ", folder, ".log 2>&1"});
  endfunction

  task automatic write_capture(string path, atw_bytes_t frames[$]);
    atw_pcap capture;
    capture = new();
    check(capture.open(path), {"open ", path});
    foreach (frames[i]) capture.write(frames[i], 64'(1000 * i));
    capture.close();
  endtask

  // Captures of the model's own frames pass tshark, damaged ones fail
  task automatic test_pcap();
    logic [3:0] types[7] = '{`ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP, `ATW_MSG_PDELAY_REQ,
                             `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU, `ATW_MSG_ANNOUNCE,
                             `ATW_MSG_SIGNALING};
    atw_encap_e encaps[5] = '{ATW_ENC_L2, ATW_ENC_VLAN1, ATW_ENC_VLAN2, ATW_ENC_IPV4,
                              ATW_ENC_IPV6};
    atw_bytes_t frames[$];
    atw_bytes_t frame;
    atw_bytes_t bad[$];
    atw_pcap capture;
    $display("pcap: tshark check of good and damaged captures");
    void'($system("rm -rf pcap_good pcap_fcs pcap_udp pcap_other pcap_none pcap_empty pcap_filter"));

    // Every message in every encapsulation
    foreach (encaps[e]) begin
      foreach (types[t]) frames.push_back(atw_frame_bytes(random_msg(types[t]),
                                                          atw_frame_default(encaps[e])));
    end
    write_capture("pcap_good/sub/good.pcap", frames);
    check(run_pcap_check("pcap_good") == 0, "good capture passes (log pcap_good.log)");

    // Bad FCS
    frame = frames[0];
    frame[frame.size()-1] ^= 8'h01;
    bad.push_back(frame);
    write_capture("pcap_fcs/bad.pcap", bad);
    check(run_pcap_check("pcap_fcs") != 0, "bad FCS fails the check");

    // UDP checksum broken under a good FCS
    frame = frames[3 * 7];
    frame[frame.size()-5] ^= 8'h01;
    frame = atw_fcs_append(frame[0:frame.size()-5]);
    bad.delete();
    bad.push_back(frame);
    write_capture("pcap_udp/bad.pcap", bad);
    check(run_pcap_check("pcap_udp") != 0, "bad UDP checksum fails the check");

    // A frame that is not PTP
    frame = frames[0];
    frame[12] = 8'h08;
    frame[13] = 8'h06;
    bad.delete();
    bad.push_back(atw_fcs_append(frame[0:frame.size()-5]));
    write_capture("pcap_other/bad.pcap", bad);
    check(run_pcap_check("pcap_other") != 0, "non-PTP frame fails the check");

    // A folder without captures
    void'($system("mkdir -p pcap_none"));
    check(run_pcap_check("pcap_none") != 0, "empty folder fails the check");

    // Captures without a single frame
    bad.delete();
    write_capture("pcap_empty/empty.pcap", bad);
    check(run_pcap_check("pcap_empty") != 0, "captures without frames fail the check");

    // The PTP filter of the writer
    capture = new();
    void'(capture.open("pcap_filter/filter.pcap"));
    check(capture.write_ptp(frames[0], 0, 0) && !capture.write_ptp(frames[0], 1, 0) &&
          !capture.write_ptp(bad[0], 0, 0) && capture.frames == 1, "write_ptp filter");
    capture.close();
  endtask

  `include "unit/refmodel/onestep_checks.svh"

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    $display("tb_refmodel: seed %0d", seed);
    void'($urandom(seed));
    test_checksums();
    test_round_trip();
    test_rx_check();
    test_corpus();
    test_clock_formats();
    test_timestamps();
    test_rates();
    test_pdelay();
    test_sync();
    test_servo();
    test_pcap();
    test_onestep_edits();
    $display("tb_refmodel: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $display("TEST FAILED: %0d of %0d checks", errors, checks);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
