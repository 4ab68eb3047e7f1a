// Atwater-PTP reference model

`include "atw_defs.vh"

package atw_ref_pkg;

  // API
  //
  // Types
  //   atw_bytes_t           bytes of a frame or message, first byte at index 0
  //   atw_fine_t            signed 128-bit count of 2^-32 ns (absolute time)
  //   atw_ivl_t             signed 64-bit interval in 2^-16 ns
  //   atw_time_t            clock value {sec, ns, frac[31:0]}
  //   atw_ts_t              timestamp {sec, ns, frac[15:0]}
  //   atw_offset_t          offset sample, signed seconds
  //   atw_encap_e           frame encapsulation
  //   atw_frame_cfg_t       addresses and tags of a frame
  //   atw_msg_t             every field of every PTP message
  //   atw_parsed_t          parser result
  //   atw_rx_reason_e       ingress check outcome, first failing check
  //   atw_rx_cfg_t          domain table seen by the ingress checks
  //   atw_nrr_window        neighborRateRatio window (class)
  //
  // Checksums
  //   atw_crc32(bytes)                      Ethernet CRC-32 (complemented)
  //   atw_fcs_append(bytes)                 bytes with FCS appended
  //   atw_fcs_ok(frame)                     FCS of a whole frame is good
  //   atw_ones_sum(bytes, first, count)     16-bit ones'-complement sum
  //   atw_ipv4_header_csum(bytes, first)    checksum of a 20-byte IPv4 header
  //   atw_udp_csum(frame, ip_first, udp_first, is_ipv6)
  //
  // Messages and frames
  //   atw_msg_default(type)                 message with the generated defaults
  //   atw_msg_length(msg)                   natural messageLength
  //   atw_msg_bytes(msg)                    PTP message bytes
  //   atw_frame_default(encap)              frame settings for an encapsulation
  //   atw_frame_wrap(ptp, msg_type, cfg)    complete frame with FCS and padding
  //   atw_frame_bytes(msg, cfg)             atw_frame_wrap(atw_msg_bytes(msg))
  //   atw_parse(frame)                      fields of a frame
  //   atw_msg_equal(a, b, why)              field compare, why names the first
  //                                         difference
  //
  // Ingress checks
  //   atw_rx_cfg_default()                  reset domain table
  //   atw_rx_check(frame, err, cfg)         reason of the first failing check
  //   atw_min_length(type)                  shortest accepted messageLength
  //   atw_rx_reason_name(reason) / atw_rx_reason_of(name)
  //   ATW_RX_COUNTERS, atw_rx_counter_name(c)  RX_FRAMES to RX_ERR_RESERVED,
  //                                         counter c at byte offset 4c of
  //                                         the port RX window
  //   atw_rx_deltas(reason, deltas)         increment of each RX counter
  //
  // Frame corpus
  //   atw_corpus_entry_t                    one frame with its expected reason
  //   atw_corpus_read(path, entries, cfg)   read dv/tests/cases/corpus.hex
  //   atw_find_file(path)                   path relative to the repository,
  //                                         seen from a build folder
  //
  // Timestamps and clock formats
  //   atw_time_to_fine / atw_fine_to_time   clock value
  //   atw_ts_to_fine / atw_fine_to_ts       timestamp, floor to 2^-16 ns
  //   atw_wts_to_fine(wts80)                wire timestamp {sec48, ns32}
  //   atw_fine_to_wts(fine)                 whole nanoseconds, floor
  //   atw_time_pack / atw_time_unpack       110-bit clock value
  //   atw_ts_pack / atw_ts_unpack           94-bit timestamp
  //   atw_offset_pack / atw_offset_unpack   110-bit offset sample
  //   atw_time_add(t, ivl)                  clock value plus interval
  //   atw_time_sub(a, b)                    a - b in 2^-32 ns
  //   atw_time_cmp(a, b)                    -1, 0 or 1
  //   atw_fine_to_ivl / atw_ivl_to_fine     2^-32 ns and 2^-16 ns, floor
  //   atw_ivl_between(a, b)                 a - b with both floored to 2^-16 ns
  //   atw_fine_to_offset / atw_offset_to_fine
  //   atw_offset_sub(a, b)                  offset of two clock values
  //   atw_ts_ingress(t, rx_lat, phase, asymmetry)
  //   atw_ts_egress(t, tx_lat, phase)
  //
  // Rates, peer delay and sync
  //   atw_ratio_real(eps) / atw_eps_from_real(ratio)
  //   atw_rate_term(ivl, eps)               floor(ivl x eps / 2^41), ivl cut to
  //                                         the 48-bit multiplier operand
  //   atw_rate_apply(ivl, eps)              ivl + atw_rate_term(ivl, eps)
  //   atw_rate_compose(a, b)                epsilon of the product of ratios
  //   atw_nrr_eps_check(dt3, dt4, eps)      divider rule, 0 when not updatable
  //   atw_nrr_eps(t3_first, t4_first, t3_last, t4_last)
  //   atw_mean_link_delay(t1, t2, t3, t4, nrr_eps)
  //   atw_nrr_window                        sliding-window rate estimate of
  //                                         the link models (not the engine)
  //   atw_pd_port                           published delay and ratio of one
  //                                         initiator port: exchange(t1..t4),
  //                                         reset() on a core or port reset
  //   atw_link_local(D, n)                  D' = D - floor(D n / 2^41)
  //   atw_link_gm(D, csro)                  D + floor(D csro / 2^41)
  //   atw_upstream_tx_time(t, D, n)         t - D'
  //   atw_rate_ratio(csro, n)
  //   atw_offset_sample(dom_ingress, origin, corr, D, csro)
  //   atw_sample_allowed(origin_wts, corr, D, csro)
  //   atw_relay_corr(received_corr, rr_eps, egress, upstream_tx_time)
  //   atw_relay_corr_spec(received_corr, rr_eps, n, D, egress, ingress)
  //
  // Servo
  //   atw_servo_model                       double-precision loop of one domain
  //     configure(window, kp, ki, step_threshold, freq_clamp, lock_threshold,
  //               outlier_gate, lock_count, reject_limit)
  //     set_enable(on), set_loss_sync(on), clock_stepped()
  //     hold_expired() returns 1 and sets adjust to the integral part when
  //     P_HOLD cycles have passed since the last PI sample (p_hold 0 never)
  //     sample(offset) returns atw_servo_result_e and sets step_value (the
  //     clock-format value to step by), adjust (2^-32 ns per cycle), state,
  //     unusable, median_e
  //
  // Rounding follows the formulas of the specification. Where it states
  // none, a result is rounded toward minus infinity once, at the end.
  // Times (atw_fine_t) are floored to 2^-16 ns before interval arithmetic.

  // Types
  typedef byte unsigned atw_bytes_t[$];
  typedef logic signed [127:0] atw_fine_t;
  typedef longint atw_ivl_t;

  typedef struct packed {
    logic [`ATW_SEC_W-1:0]  sec;
    logic [`ATW_NS_W-1:0]   ns;
    logic [`ATW_FRAC_W-1:0] frac;
  } atw_time_t;

  typedef struct packed {
    logic [`ATW_SEC_W-1:0]     sec;
    logic [`ATW_NS_W-1:0]      ns;
    logic [`ATW_TS_FRAC_W-1:0] frac;
  } atw_ts_t;

  typedef struct packed {
    logic signed [`ATW_SEC_W-1:0] sec;
    logic [`ATW_NS_W-1:0]         ns;
    logic [`ATW_FRAC_W-1:0]       frac;
  } atw_offset_t;

  typedef enum int {
    ATW_ENC_L2,
    ATW_ENC_VLAN1,
    ATW_ENC_VLAN2,
    ATW_ENC_IPV4,
    ATW_ENC_IPV6
  } atw_encap_e;

  typedef struct {
    atw_encap_e   encap;
    logic [47:0]  dst_mac;
    logic [47:0]  src_mac;
    logic [15:0]  outer_tpid;
    logic [15:0]  outer_tci;
    logic [15:0]  inner_tpid;
    logic [15:0]  inner_tci;
    logic [31:0]  ipv4_src;
    logic [31:0]  ipv4_dst;
    logic [127:0] ipv6_src;
    logic [127:0] ipv6_dst;
    logic [7:0]   hop_limit;
    logic [15:0]  udp_port;
    bit           udp_zero_csum;
    bit           auto_addr;
  } atw_frame_cfg_t;

  typedef struct {
    logic [3:0]  msg_type;
    logic [3:0]  major_sdo;
    logic [3:0]  version;
    logic [3:0]  minor_version;
    logic [15:0] length;
    logic [7:0]  domain_num;
    logic [7:0]  minor_sdo;
    logic [15:0] flags;
    logic [63:0] corr;
    logic [31:0] type_specific;
    logic [79:0] src_id;
    logic [15:0] seq;
    logic [7:0]  control;
    logic [7:0]  log_int;
    logic [79:0] origin;
    logic [79:0] req_id;
    logic [79:0] target_id;
    bit          fu_tlv;
    logic [31:0] csro;
    logic [15:0] gm_tbi;
    logic [95:0] gm_phase;
    logic [31:0] gm_freq;
    logic [15:0] utc_offset;
    logic [7:0]  prio1;
    logic [31:0] quality;
    logic [7:0]  prio2;
    logic [63:0] gm_id;
    logic [15:0] steps;
    logic [7:0]  time_source;
    bit          trace_tlv;
    int          trace_len;
    logic [63:0] trace[64];
    logic [23:0] sig_subtype;
    logic [7:0]  sig_int0;
    logic [7:0]  sig_int1;
    logic [7:0]  sig_int2;
    logic [7:0]  sig_flags;
  } atw_msg_t;

  typedef struct {
    bit             is_ptp;
    bit             fcs_ok;
    bit             ip_csum_ok;
    bit             udp_csum_ok;
    atw_encap_e     encap;
    int             tags;
    logic [47:0]    dst_mac;
    logic [47:0]    src_mac;
    logic [15:0]    udp_port;
    int             ptp_offset;
    int             ptp_avail;
    atw_msg_t       msg;
  } atw_parsed_t;

  typedef enum int {
    ATW_RX_OK,
    ATW_RX_NOT_PTP,
    ATW_RX_FCS,
    ATW_RX_TRUNCATED,
    ATW_RX_VERSION,
    ATW_RX_TYPE,
    ATW_RX_LENGTH,
    ATW_RX_DOMAIN,
    ATW_RX_SDO,
    ATW_RX_RESERVED
  } atw_rx_reason_e;

  typedef struct {
    bit         enable[`ATW_MAX_DOMAINS];
    logic [7:0] domain_num[`ATW_MAX_DOMAINS];
    logic [3:0] major_sdo[`ATW_MAX_DOMAINS];
    logic [7:0] minor_sdo[`ATW_MAX_DOMAINS];
    int         num_domains;
  } atw_rx_cfg_t;

  // Constants
  localparam atw_fine_t ATW_FINE_PER_NS = 128'sd1 <<< 32;
  localparam atw_fine_t ATW_FINE_PER_SEC = 128'sd1000000000 <<< 32;
  localparam atw_fine_t ATW_FINE_WRAP = ATW_FINE_PER_SEC <<< 48;
  localparam atw_fine_t ATW_RATE_ONE = 128'sd1 <<< `ATW_RATE_SHIFT;

  // Checksums

  function automatic logic [31:0] atw_crc32(atw_bytes_t data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc = crc ^ {24'd0, data[i]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic atw_bytes_t atw_fcs_append(atw_bytes_t data);
    logic [31:0] fcs;
    atw_bytes_t result;
    fcs = atw_crc32(data);
    result = data;
    for (int i = 0; i < 4; i++) result.push_back(fcs[8*i+:8]);
    return result;
  endfunction

  function automatic bit atw_fcs_ok(atw_bytes_t frame);
    atw_bytes_t body;
    logic [31:0] fcs;
    if (frame.size() < 5) return 0;
    body = frame[0:frame.size()-5];
    fcs = {frame[frame.size()-1], frame[frame.size()-2], frame[frame.size()-3],
           frame[frame.size()-4]};
    return fcs == atw_crc32(body);
  endfunction

  function automatic logic [15:0] atw_ones_sum(atw_bytes_t data, int first, int count);
    logic [31:0] sum;
    logic [15:0] word;
    sum = 0;
    for (int i = 0; i < count; i += 2) begin
      word[15:8] = data[first+i];
      word[7:0] = (i + 1 < count) ? data[first+i+1] : 8'h00;
      sum += {16'd0, word};
      sum = {16'd0, sum[15:0]} + {16'd0, sum[31:16]};
    end
    return sum[15:0];
  endfunction

  function automatic logic [15:0] atw_ipv4_header_csum(atw_bytes_t data, int first);
    atw_bytes_t header;
    for (int i = 0; i < 20; i++) header.push_back(data[first+i]);
    header[10] = 0;
    header[11] = 0;
    return ~atw_ones_sum(header, 0, 20);
  endfunction

  // Checksum over the pseudo-header and the UDP datagram, with the checksum
  // field taken as zero
  function automatic logic [15:0] atw_udp_csum(atw_bytes_t frame, int ip_first, int udp_first,
                                               bit is_ipv6);
    atw_bytes_t pseudo;
    int udp_length;
    logic [15:0] sum;
    udp_length = {frame[udp_first+4], frame[udp_first+5]};
    if (is_ipv6) begin
      for (int i = 0; i < 32; i++) pseudo.push_back(frame[ip_first+8+i]);
      atw_put(pseudo, udp_length, 4);
      atw_put(pseudo, 17, 4);
    end else begin
      for (int i = 0; i < 8; i++) pseudo.push_back(frame[ip_first+12+i]);
      atw_put(pseudo, 17, 2);
      atw_put(pseudo, udp_length, 2);
    end
    for (int i = 0; i < udp_length; i++) begin
      pseudo.push_back((i == 6 || i == 7) ? 8'h00 : frame[udp_first+i]);
    end
    sum = ~atw_ones_sum(pseudo, 0, pseudo.size());
    return (sum == 16'h0000) ? 16'hFFFF : sum;
  endfunction

  // Messages

  function automatic void atw_put(ref atw_bytes_t q, input logic [127:0] value, input int count);
    for (int i = count - 1; i >= 0; i--) q.push_back(value[8*i+:8]);
  endfunction

  function automatic logic [127:0] atw_get(atw_bytes_t q, int first, int count);
    logic [127:0] value;
    value = 0;
    for (int i = 0; i < count; i++) begin
      value = value << 8;
      if (first + i >= 0 && first + i < q.size()) value[7:0] = q[first+i];
    end
    return value;
  endfunction

  function automatic logic [7:0] atw_control_of(logic [3:0] msg_type);
    case (msg_type)
      `ATW_MSG_SYNC:       return 8'd0;
      `ATW_MSG_DELAY_REQ:  return 8'd1;
      `ATW_MSG_FOLLOW_UP:  return 8'd2;
      `ATW_MSG_DELAY_RESP: return 8'd3;
      `ATW_MSG_MANAGEMENT: return 8'd4;
      default:             return 8'd5;
    endcase
  endfunction

  function automatic atw_msg_t atw_msg_default(logic [3:0] msg_type);
    atw_msg_t msg;
    msg = '{default: 0};
    msg.msg_type = msg_type;
    msg.version = `ATW_VERSION_PTP;
    msg.minor_version = `ATW_MINOR_VERSION;
    msg.control = atw_control_of(msg_type);
    case (msg_type)
      `ATW_MSG_PDELAY_REQ, `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU: begin
        msg.major_sdo = `ATW_SDO_CMLDS;
      end
      default: msg.major_sdo = `ATW_SDO_GPTP;
    endcase
    case (msg_type)
      `ATW_MSG_SYNC: msg.flags[`ATW_FLAG_TWO_STEP] = 1'b1;
      `ATW_MSG_FOLLOW_UP: msg.fu_tlv = 1'b1;
      `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU: msg.log_int = 8'h7F;
      `ATW_MSG_ANNOUNCE: msg.trace_tlv = 1'b1;
      `ATW_MSG_SIGNALING: begin
        msg.sig_subtype = `ATW_ORG_SUB_MSG_INT;
        msg.target_id = {80{1'b1}};
      end
      default: ;
    endcase
    return msg;
  endfunction

  // Announce carries the pathTrace TLV header whenever trace_tlv is set,
  // so its length is 68 + 8N
  function automatic int atw_msg_length(atw_msg_t msg);
    case (msg.msg_type)
      `ATW_MSG_SYNC: return msg.fu_tlv ? 76 : 44;
      `ATW_MSG_FOLLOW_UP: return msg.fu_tlv ? 76 : 44;
      `ATW_MSG_DELAY_REQ: return 44;
      `ATW_MSG_DELAY_RESP: return 54;
      `ATW_MSG_PDELAY_REQ, `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU: return 54;
      `ATW_MSG_ANNOUNCE: return 64 + (msg.trace_tlv ? 4 + 8 * msg.trace_len : 0);
      `ATW_MSG_SIGNALING: return 60;
      default: return 34;
    endcase
  endfunction

  function automatic atw_bytes_t atw_msg_bytes(atw_msg_t msg);
    atw_bytes_t q;
    int length;
    length = (msg.length != 0) ? int'(msg.length) : atw_msg_length(msg);

    // Common header
    q.push_back({msg.major_sdo, msg.msg_type});
    q.push_back({msg.minor_version, msg.version});
    atw_put(q, length, 2);
    q.push_back(msg.domain_num);
    q.push_back(msg.minor_sdo);
    atw_put(q, msg.flags, 2);
    atw_put(q, msg.corr, 8);
    atw_put(q, msg.type_specific, 4);
    atw_put(q, msg.src_id, 10);
    atw_put(q, msg.seq, 2);
    q.push_back(msg.control);
    q.push_back(msg.log_int);

    // Body
    case (msg.msg_type)
      `ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP, `ATW_MSG_DELAY_REQ: begin
        atw_put(q, msg.origin, 10);
        if (msg.fu_tlv && msg.msg_type != `ATW_MSG_DELAY_REQ) begin
          atw_put(q, `ATW_TLV_ORG_EXT, 2);
          atw_put(q, 28, 2);
          atw_put(q, `ATW_ORG_ID_8021, 3);
          atw_put(q, `ATW_ORG_SUB_FU_INFO, 3);
          atw_put(q, msg.csro, 4);
          atw_put(q, msg.gm_tbi, 2);
          atw_put(q, msg.gm_phase, 12);
          atw_put(q, msg.gm_freq, 4);
        end
      end
      `ATW_MSG_DELAY_RESP, `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU: begin
        atw_put(q, msg.origin, 10);
        atw_put(q, msg.req_id, 10);
      end
      `ATW_MSG_PDELAY_REQ: begin
        atw_put(q, msg.origin, 10);
        atw_put(q, 0, 10);
      end
      `ATW_MSG_ANNOUNCE: begin
        atw_put(q, msg.origin, 10);
        atw_put(q, msg.utc_offset, 2);
        q.push_back(0);
        q.push_back(msg.prio1);
        atw_put(q, msg.quality, 4);
        q.push_back(msg.prio2);
        atw_put(q, msg.gm_id, 8);
        atw_put(q, msg.steps, 2);
        q.push_back(msg.time_source);
        if (msg.trace_tlv) begin
          atw_put(q, `ATW_TLV_PATH_TRACE, 2);
          atw_put(q, 8 * msg.trace_len, 2);
          for (int i = 0; i < msg.trace_len; i++) atw_put(q, msg.trace[i], 8);
        end
      end
      `ATW_MSG_SIGNALING: begin
        atw_put(q, msg.target_id, 10);
        atw_put(q, `ATW_TLV_ORG_EXT, 2);
        atw_put(q, 12, 2);
        atw_put(q, `ATW_ORG_ID_8021, 3);
        atw_put(q, msg.sig_subtype, 3);
        if (msg.sig_subtype == `ATW_ORG_SUB_GPTP_CAP) begin
          q.push_back(msg.sig_int0);
          q.push_back(msg.sig_flags);
          atw_put(q, 0, 4);
        end else begin
          q.push_back(msg.sig_int0);
          q.push_back(msg.sig_int1);
          q.push_back(msg.sig_int2);
          q.push_back(msg.sig_flags);
          atw_put(q, 0, 2);
        end
      end
      default: ;
    endcase
    return q;
  endfunction

  // Frames

  function automatic bit atw_is_event(logic [3:0] msg_type);
    return msg_type < 4'h8;
  endfunction

  function automatic bit atw_is_pdelay(logic [3:0] msg_type);
    return msg_type == `ATW_MSG_PDELAY_REQ || msg_type == `ATW_MSG_PDELAY_RESP ||
           msg_type == `ATW_MSG_PDELAY_RFU;
  endfunction

  function automatic atw_frame_cfg_t atw_frame_default(atw_encap_e encap);
    atw_frame_cfg_t cfg;
    cfg.encap = encap;
    cfg.dst_mac = `ATW_PTP_DA;
    cfg.src_mac = 48'h02_00_00_00_00_01;
    cfg.outer_tpid = (encap == ATW_ENC_VLAN2) ? `ATW_ETHERTYPE_QINQ : `ATW_ETHERTYPE_VLAN;
    cfg.outer_tci = 16'h6005;
    cfg.inner_tpid = `ATW_ETHERTYPE_VLAN;
    cfg.inner_tci = 16'h6006;
    cfg.ipv4_src = 32'hC0A8_0001;
    cfg.ipv4_dst = 32'hE000_0181;
    cfg.ipv6_src = 128'hFE80_0000_0000_0000_0000_00FF_FE00_0001;
    cfg.ipv6_dst = 128'hFF0E_0000_0000_0000_0000_0000_0000_0181;
    cfg.hop_limit = 8'd1;
    cfg.udp_port = 0;
    cfg.udp_zero_csum = 0;
    cfg.auto_addr = 1;
    return cfg;
  endfunction

  // Wrap a PTP message into a frame. With auto_addr the multicast addresses
  // follow the message type (peer delay to 224.0.0.107 and FF02::6B).
  function automatic atw_bytes_t atw_frame_wrap(atw_bytes_t ptp, logic [3:0] msg_type,
                                                atw_frame_cfg_t cfg);
    atw_bytes_t frame;
    logic [47:0] dst_mac;
    logic [31:0] ipv4_dst;
    logic [127:0] ipv6_dst;
    logic [15:0] port;
    logic [15:0] csum;
    int ip_first;
    int udp_first;
    int udp_length;

    // Pick addresses
    dst_mac = cfg.dst_mac;
    ipv4_dst = cfg.ipv4_dst;
    ipv6_dst = cfg.ipv6_dst;
    port = cfg.udp_port;
    if (cfg.auto_addr) begin
      ipv4_dst = atw_is_pdelay(msg_type) ? 32'hE000_006B : 32'hE000_0181;
      ipv6_dst = atw_is_pdelay(msg_type) ? 128'hFF02_0000_0000_0000_0000_0000_0000_006B
                                         : 128'hFF0E_0000_0000_0000_0000_0000_0000_0181;
      if (cfg.encap == ATW_ENC_IPV4) dst_mac = {24'h01_00_5E, 1'b0, ipv4_dst[22:0]};
      if (cfg.encap == ATW_ENC_IPV6) dst_mac = {16'h3333, ipv6_dst[31:0]};
      port = atw_is_event(msg_type) ? `ATW_UDP_EVENT : `ATW_UDP_GENERAL;
    end

    // Ethernet header and tags
    atw_put(frame, dst_mac, 6);
    atw_put(frame, cfg.src_mac, 6);
    if (cfg.encap == ATW_ENC_VLAN1 || cfg.encap == ATW_ENC_VLAN2) begin
      atw_put(frame, cfg.outer_tpid, 2);
      atw_put(frame, cfg.outer_tci, 2);
    end
    if (cfg.encap == ATW_ENC_VLAN2) begin
      atw_put(frame, cfg.inner_tpid, 2);
      atw_put(frame, cfg.inner_tci, 2);
    end

    // Payload
    udp_length = 8 + ptp.size();
    case (cfg.encap)
      ATW_ENC_IPV4: begin
        atw_put(frame, `ATW_ETHERTYPE_IPV4, 2);
        ip_first = frame.size();
        frame.push_back(8'h45);
        frame.push_back(8'h00);
        atw_put(frame, 20 + udp_length, 2);
        atw_put(frame, 0, 4);
        frame.push_back(cfg.hop_limit);
        frame.push_back(8'd17);
        atw_put(frame, 0, 2);
        atw_put(frame, cfg.ipv4_src, 4);
        atw_put(frame, ipv4_dst, 4);
        csum = atw_ipv4_header_csum(frame, ip_first);
        frame[ip_first+10] = csum[15:8];
        frame[ip_first+11] = csum[7:0];
      end
      ATW_ENC_IPV6: begin
        atw_put(frame, `ATW_ETHERTYPE_IPV6, 2);
        ip_first = frame.size();
        atw_put(frame, 32'h6000_0000, 4);
        atw_put(frame, udp_length, 2);
        frame.push_back(8'd17);
        frame.push_back(cfg.hop_limit);
        atw_put(frame, cfg.ipv6_src, 16);
        atw_put(frame, ipv6_dst, 16);
      end
      default: atw_put(frame, `ATW_ETHERTYPE_PTP, 2);
    endcase
    if (cfg.encap == ATW_ENC_IPV4 || cfg.encap == ATW_ENC_IPV6) begin
      udp_first = frame.size();
      atw_put(frame, port, 2);
      atw_put(frame, port, 2);
      atw_put(frame, udp_length, 2);
      atw_put(frame, 0, 2);
    end
    foreach (ptp[i]) frame.push_back(ptp[i]);
    if (cfg.encap == ATW_ENC_IPV4 || cfg.encap == ATW_ENC_IPV6) begin
      if (!(cfg.udp_zero_csum && cfg.encap == ATW_ENC_IPV4)) begin
        csum = atw_udp_csum(frame, ip_first, udp_first, cfg.encap == ATW_ENC_IPV6);
        frame[udp_first+6] = csum[15:8];
        frame[udp_first+7] = csum[7:0];
      end
    end

    // Pad and append FCS
    while (frame.size() < 60) frame.push_back(8'h00);
    return atw_fcs_append(frame);
  endfunction

  function automatic atw_bytes_t atw_frame_bytes(atw_msg_t msg, atw_frame_cfg_t cfg);
    return atw_frame_wrap(atw_msg_bytes(msg), msg.msg_type, cfg);
  endfunction

  // Parser

  function automatic atw_msg_t atw_parse_msg(atw_bytes_t q, int first, int avail);
    atw_msg_t msg;
    int body;
    int tlv;
    msg = '{default: 0};
    msg.major_sdo = q[first][7:4];
    msg.msg_type = q[first][3:0];
    msg.minor_version = atw_get(q, first + 1, 1) >> 4;
    msg.version = atw_get(q, first + 1, 1);
    msg.length = atw_get(q, first + 2, 2);
    msg.domain_num = atw_get(q, first + 4, 1);
    msg.minor_sdo = atw_get(q, first + 5, 1);
    msg.flags = atw_get(q, first + 6, 2);
    msg.corr = atw_get(q, first + 8, 8);
    msg.type_specific = atw_get(q, first + 16, 4);
    msg.src_id = atw_get(q, first + 20, 10);
    msg.seq = atw_get(q, first + 30, 2);
    msg.control = atw_get(q, first + 32, 1);
    msg.log_int = atw_get(q, first + 33, 1);
    body = first + 34;
    case (msg.msg_type)
      `ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP, `ATW_MSG_DELAY_REQ: begin
        msg.origin = atw_get(q, body, 10);
        if (avail >= 76 && atw_get(q, body + 10, 2) == `ATW_TLV_ORG_EXT &&
            atw_get(q, body + 17, 3) == `ATW_ORG_SUB_FU_INFO) begin
          msg.fu_tlv = 1;
          msg.csro = atw_get(q, body + 20, 4);
          msg.gm_tbi = atw_get(q, body + 24, 2);
          msg.gm_phase = atw_get(q, body + 26, 12);
          msg.gm_freq = atw_get(q, body + 38, 4);
        end
      end
      `ATW_MSG_DELAY_RESP, `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU: begin
        msg.origin = atw_get(q, body, 10);
        msg.req_id = atw_get(q, body + 10, 10);
      end
      `ATW_MSG_PDELAY_REQ: msg.origin = atw_get(q, body, 10);
      `ATW_MSG_ANNOUNCE: begin
        msg.origin = atw_get(q, body, 10);
        msg.utc_offset = atw_get(q, body + 10, 2);
        msg.prio1 = atw_get(q, body + 13, 1);
        msg.quality = atw_get(q, body + 14, 4);
        msg.prio2 = atw_get(q, body + 18, 1);
        msg.gm_id = atw_get(q, body + 19, 8);
        msg.steps = atw_get(q, body + 27, 2);
        msg.time_source = atw_get(q, body + 29, 1);
        tlv = body + 30;
        if (avail >= 68 && atw_get(q, tlv, 2) == `ATW_TLV_PATH_TRACE) begin
          msg.trace_tlv = 1;
          msg.trace_len = int'(atw_get(q, tlv + 2, 2)) / 8;
          if (msg.trace_len > 64) msg.trace_len = 64;
          for (int i = 0; i < msg.trace_len; i++) msg.trace[i] = atw_get(q, tlv + 4 + 8 * i, 8);
        end
      end
      `ATW_MSG_SIGNALING: begin
        msg.target_id = atw_get(q, body, 10);
        msg.sig_subtype = atw_get(q, body + 17, 3);
        msg.sig_int0 = atw_get(q, body + 20, 1);
        if (msg.sig_subtype == `ATW_ORG_SUB_GPTP_CAP) begin
          msg.sig_flags = atw_get(q, body + 21, 1);
        end else begin
          msg.sig_int1 = atw_get(q, body + 21, 1);
          msg.sig_int2 = atw_get(q, body + 22, 1);
          msg.sig_flags = atw_get(q, body + 23, 1);
        end
      end
      default: ;
    endcase
    return msg;
  endfunction

  // Locate the PTP message by the rules of the ingress parser. ptp_avail is
  // the received length, from the PTP header up to the FCS.
  function automatic atw_parsed_t atw_parse(atw_bytes_t frame);
    atw_parsed_t result;
    int position;
    logic [15:0] ethertype;
    logic [15:0] fragment;
    int ip_first;
    int udp_first;
    int end_of_data;
    int udp_length;
    result.is_ptp = 0;
    result.ip_csum_ok = 0;
    result.udp_csum_ok = 0;
    result.tags = 0;
    result.dst_mac = 0;
    result.src_mac = 0;
    result.udp_port = 0;
    result.ptp_offset = 0;
    result.ptp_avail = 0;
    result.msg = '{default: 0};
    result.encap = ATW_ENC_L2;
    result.fcs_ok = atw_fcs_ok(frame);
    end_of_data = frame.size() - 4;
    if (end_of_data < 14) return result;
    result.dst_mac = atw_get(frame, 0, 6);
    result.src_mac = atw_get(frame, 6, 6);

    // Skip up to two VLAN tags
    position = 12;
    ethertype = atw_get(frame, position, 2);
    while ((ethertype == `ATW_ETHERTYPE_VLAN || ethertype == `ATW_ETHERTYPE_QINQ) &&
           result.tags < 2) begin
      position += 4;
      result.tags++;
      ethertype = atw_get(frame, position, 2);
    end
    position += 2;
    result.encap = (result.tags == 2) ? ATW_ENC_VLAN2 :
                   (result.tags == 1) ? ATW_ENC_VLAN1 : ATW_ENC_L2;
    ip_first = position;

    // Find the message
    case (ethertype)
      `ATW_ETHERTYPE_PTP: begin
        result.ptp_offset = position;
      end
      `ATW_ETHERTYPE_IPV4: begin
        udp_first = ip_first + 4 * int'(atw_get(frame, ip_first, 1) & 8'h0F);
        fragment = atw_get(frame, ip_first + 6, 2);
        if (atw_get(frame, ip_first, 1) >> 4 == 4 && (atw_get(frame, ip_first, 1) & 8'h0F) >= 5 &&
            !fragment[13] && fragment[12:0] == 0 && atw_get(frame, ip_first + 9, 1) == 17 &&
            udp_first + 8 <= end_of_data) begin
          result.udp_port = atw_get(frame, udp_first + 2, 2);
          result.encap = ATW_ENC_IPV4;
          result.ptp_offset = udp_first + 8;
          result.ip_csum_ok = atw_ipv4_header_csum(frame, ip_first) ==
                              atw_get(frame, ip_first + 10, 2);
          udp_length = atw_get(frame, udp_first + 4, 2);
          result.udp_csum_ok = (atw_get(frame, udp_first + 6, 2) == 0) ||
              (udp_first + udp_length <= end_of_data &&
               atw_udp_csum(frame, ip_first, udp_first, 0) == atw_get(frame, udp_first + 6, 2));
        end
      end
      `ATW_ETHERTYPE_IPV6: begin
        udp_first = ip_first + 40;
        if (atw_get(frame, ip_first, 1) >> 4 == 6 && atw_get(frame, ip_first + 6, 1) == 17 &&
            udp_first + 8 <= end_of_data) begin
          result.udp_port = atw_get(frame, udp_first + 2, 2);
          result.encap = ATW_ENC_IPV6;
          result.ptp_offset = udp_first + 8;
          result.ip_csum_ok = 1;
          udp_length = atw_get(frame, udp_first + 4, 2);
          result.udp_csum_ok = udp_first + udp_length <= end_of_data &&
              atw_udp_csum(frame, ip_first, udp_first, 1) == atw_get(frame, udp_first + 6, 2);
        end
      end
      default: ;
    endcase
    if (ethertype == `ATW_ETHERTYPE_PTP) begin
      result.is_ptp = result.ptp_offset <= end_of_data;
    end else if (result.encap == ATW_ENC_IPV4 || result.encap == ATW_ENC_IPV6) begin
      result.is_ptp = result.udp_port == `ATW_UDP_EVENT || result.udp_port == `ATW_UDP_GENERAL;
    end
    if (result.is_ptp) begin
      result.ptp_avail = end_of_data - result.ptp_offset;
      if (result.ptp_avail > 0) result.msg = atw_parse_msg(frame, result.ptp_offset,
                                                         result.ptp_avail);
    end
    return result;
  endfunction

  function automatic bit atw_msg_equal(atw_msg_t a, atw_msg_t b, output string why);
    why = "";
    if (a.msg_type != b.msg_type) why = $sformatf("messageType %0h/%0h", a.msg_type, b.msg_type);
    else if (a.major_sdo != b.major_sdo) why = "majorSdoId";
    else if (a.version != b.version || a.minor_version != b.minor_version) why = "version";
    else if (a.domain_num != b.domain_num) why = "domainNumber";
    else if (a.minor_sdo != b.minor_sdo) why = "minorSdoId";
    else if (a.flags != b.flags) why = $sformatf("flags %h/%h", a.flags, b.flags);
    else if (a.corr != b.corr) why = $sformatf("correctionField %h/%h", a.corr, b.corr);
    else if (a.src_id != b.src_id) why = "sourcePortIdentity";
    else if (a.seq != b.seq) why = $sformatf("sequenceId %0d/%0d", a.seq, b.seq);
    else if (a.log_int != b.log_int) why = "logMessageInterval";
    else if (a.origin != b.origin) why = $sformatf("timestamp %h/%h", a.origin, b.origin);
    else if (a.req_id != b.req_id) why = "requestingPortIdentity";
    else if (a.target_id != b.target_id) why = "targetPortIdentity";
    else if (a.fu_tlv != b.fu_tlv || a.csro != b.csro || a.gm_tbi != b.gm_tbi ||
             a.gm_phase != b.gm_phase || a.gm_freq != b.gm_freq) why = "Follow_Up TLV";
    else if (a.utc_offset != b.utc_offset || a.prio1 != b.prio1 || a.quality != b.quality ||
             a.prio2 != b.prio2 || a.gm_id != b.gm_id || a.steps != b.steps ||
             a.time_source != b.time_source) why = "Announce body";
    else if (a.trace_tlv != b.trace_tlv || a.trace_len != b.trace_len) why = "pathTrace length";
    else if (a.sig_subtype != b.sig_subtype || a.sig_int0 != b.sig_int0 ||
             a.sig_int1 != b.sig_int1 || a.sig_int2 != b.sig_int2 ||
             a.sig_flags != b.sig_flags) why = "Signaling TLV";
    else begin
      for (int i = 0; i < a.trace_len && i < 64; i++) begin
        if (a.trace[i] != b.trace[i] && why == "") why = $sformatf("pathTrace entry %0d", i);
      end
    end
    return why == "";
  endfunction

  // Ingress checks

  function automatic atw_rx_cfg_t atw_rx_cfg_default();
    atw_rx_cfg_t cfg;
    for (int d = 0; d < `ATW_MAX_DOMAINS; d++) begin
      cfg.enable[d] = 0;
      cfg.domain_num[d] = d;
      cfg.major_sdo[d] = `ATW_SDO_GPTP;
      cfg.minor_sdo[d] = 0;
    end
    cfg.num_domains = `ATW_MAX_DOMAINS;
    return cfg;
  endfunction

  function automatic string atw_rx_reason_name(atw_rx_reason_e reason);
    case (reason)
      ATW_RX_OK:        return "ok";
      ATW_RX_NOT_PTP:   return "not_ptp";
      ATW_RX_FCS:       return "fcs";
      ATW_RX_TRUNCATED: return "truncated";
      ATW_RX_VERSION:   return "version";
      ATW_RX_TYPE:      return "type";
      ATW_RX_LENGTH:    return "length";
      ATW_RX_DOMAIN:    return "domain";
      ATW_RX_SDO:       return "sdo";
      ATW_RX_RESERVED:  return "reserved";
      default:          return "unknown";
    endcase
  endfunction

  function automatic atw_rx_reason_e atw_rx_reason_of(string name);
    atw_rx_reason_e reason;
    reason = reason.first();
    do begin
      if (atw_rx_reason_name(reason) == name) return reason;
      reason = reason.next();
    end while (reason != reason.first());
    return ATW_RX_NOT_PTP;
  endfunction

  // RX counters in register order
  localparam int ATW_RX_COUNTERS = 11;

  function automatic string atw_rx_counter_name(int counter);
    string names[ATW_RX_COUNTERS] = '{
        "RX_FRAMES", "RX_PTP", "RX_GOOD", "RX_ERR_FCS", "RX_ERR_TRUNCATED", "RX_ERR_VERSION",
        "RX_ERR_TYPE", "RX_ERR_LENGTH", "RX_ERR_DOMAIN", "RX_ERR_SDO", "RX_ERR_RESERVED"};
    return (counter >= 0 && counter < ATW_RX_COUNTERS) ? names[counter] : "unknown";
  endfunction

  // Every frame counts in RX_FRAMES, a PTP frame in RX_PTP and in exactly one
  // of RX_GOOD and the error counters, which follow the reasons in order
  function automatic void atw_rx_deltas(atw_rx_reason_e reason, output int deltas[ATW_RX_COUNTERS]);
    foreach (deltas[c]) deltas[c] = 0;
    deltas[0] = 1;
    if (reason == ATW_RX_NOT_PTP) return;
    deltas[1] = 1;
    if (reason == ATW_RX_OK) deltas[2] = 1;
    else deltas[3 + int'(reason) - int'(ATW_RX_FCS)] = 1;
  endfunction

  // Shortest messageLength accepted for a message type
  function automatic int atw_min_length(logic [3:0] msg_type);
    case (msg_type)
      `ATW_MSG_SYNC, `ATW_MSG_DELAY_REQ: return 44;
      `ATW_MSG_FOLLOW_UP: return 76;
      `ATW_MSG_PDELAY_REQ, `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU,
      `ATW_MSG_DELAY_RESP: return 54;
      `ATW_MSG_ANNOUNCE: return 64;
      `ATW_MSG_SIGNALING: return 60;
      default: return 0;
    endcase
  endfunction

  function automatic bit atw_any_set(atw_bytes_t q, int first, int count);
    for (int i = first; i < first + count; i++) if (i < q.size() && q[i] != 0) return 1;
    return 0;
  endfunction

  // Checks in the order of the ingress parser; the first failure names the
  // counter
  function automatic atw_rx_reason_e atw_rx_check(atw_bytes_t frame, bit err, atw_rx_cfg_t cfg);
    atw_parsed_t parsed;
    atw_msg_t msg;
    bit known_type;
    bit is_udp;
    int domain;
    int body;
    parsed = atw_parse(frame);
    msg = parsed.msg;
    is_udp = parsed.encap == ATW_ENC_IPV4 || parsed.encap == ATW_ENC_IPV6;
    body = parsed.ptp_offset;
    if (!parsed.is_ptp) return ATW_RX_NOT_PTP;
    if (err || !parsed.fcs_ok) return ATW_RX_FCS;
    if (parsed.ptp_avail < 34) return ATW_RX_TRUNCATED;
    if (msg.version != `ATW_VERSION_PTP) return ATW_RX_VERSION;

    // Message type
    case (msg.msg_type)
      `ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP, `ATW_MSG_PDELAY_REQ, `ATW_MSG_PDELAY_RESP,
      `ATW_MSG_PDELAY_RFU, `ATW_MSG_ANNOUNCE, `ATW_MSG_SIGNALING: known_type = 1;
      `ATW_MSG_DELAY_REQ, `ATW_MSG_DELAY_RESP: known_type = is_udp;
      default: known_type = 0;
    endcase
    if (!known_type) return ATW_RX_TYPE;

    // Length
    if (int'(msg.length) > parsed.ptp_avail || int'(msg.length) < atw_min_length(msg.msg_type)) begin
      return ATW_RX_LENGTH;
    end

    // Domain and sdoId
    if (atw_is_pdelay(msg.msg_type) && msg.major_sdo == `ATW_SDO_CMLDS) begin
      if (msg.domain_num != 0) return ATW_RX_DOMAIN;
      if (msg.minor_sdo != 0) return ATW_RX_SDO;
    end else begin
      domain = -1;
      for (int d = 0; d < cfg.num_domains; d++) begin
        if (cfg.enable[d] && cfg.domain_num[d] == msg.domain_num && domain < 0) domain = d;
      end
      if (domain < 0) return ATW_RX_DOMAIN;
      if (cfg.major_sdo[domain] != msg.major_sdo ||
          cfg.minor_sdo[domain] != msg.minor_sdo) return ATW_RX_SDO;
    end

    // Reserved fields
    if (msg.type_specific != 0) return ATW_RX_RESERVED;
    if (msg.msg_type == `ATW_MSG_PDELAY_REQ && atw_any_set(frame, body + 34, 20)) begin
      return ATW_RX_RESERVED;
    end
    if (msg.msg_type == `ATW_MSG_ANNOUNCE &&
        (atw_any_set(frame, body + 34, 10) || atw_any_set(frame, body + 46, 1))) begin
      return ATW_RX_RESERVED;
    end
    return ATW_RX_OK;
  endfunction

  // Frame corpus

  typedef struct {
    string          name;
    atw_rx_reason_e reason;
    bit             err;
    atw_bytes_t     frame;
  } atw_corpus_entry_t;

  // Tests run inside their build folder, so look a few levels up
  function automatic string atw_find_file(string path);
    string prefix;
    string root;
    int fd;

    // Look under the repository given by +ROOT first, then in the folders above
    if ($value$plusargs("ROOT=%s", root)) begin
      fd = $fopen({root, "/", path}, "r");
      if (fd != 0) begin
        $fclose(fd);
        return {root, "/", path};
      end
    end
    prefix = "";
    for (int level = 0; level < 5; level++) begin
      fd = $fopen({prefix, path}, "r");
      if (fd != 0) begin
        $fclose(fd);
        return {prefix, path};
      end
      prefix = {prefix, "../"};
    end
    return path;
  endfunction

  // Return the number of entries read, or -1 if the file cannot be read
  function automatic int atw_corpus_read(string path, ref atw_corpus_entry_t entries[$],
                                         ref atw_rx_cfg_t cfg);
    int fd;
    string line;
    string kind;
    string name;
    string reason;
    string hex;
    int err;
    int index;
    int enable;
    int number;
    int major;
    int minor;
    atw_corpus_entry_t entry;
    logic [7:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    entries.delete();
    cfg = atw_rx_cfg_default();
    while ($fgets(line, fd) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "domain") begin
        if ($sscanf(line, "%s %d %d %d %d %d", kind, index, enable, number, major, minor) == 6 &&
            index >= 0 && index < `ATW_MAX_DOMAINS) begin
          cfg.enable[index] = enable[0];
          cfg.domain_num[index] = number;
          cfg.major_sdo[index] = major;
          cfg.minor_sdo[index] = minor;
        end
      end else if (kind == "frame") begin
        if ($sscanf(line, "%s %s %s %d %s", kind, name, reason, err, hex) != 5) begin
          $fclose(fd);
          return -1;
        end
        entry.name = name;
        entry.reason = atw_rx_reason_of(reason);
        entry.err = err[0];
        entry.frame.delete();
        for (int i = 0; i + 1 < hex.len(); i += 2) begin
          void'($sscanf(hex.substr(i, i + 1), "%h", value));
          entry.frame.push_back(value);
        end
        entries.push_back(entry);
      end
    end
    $fclose(fd);
    return entries.size();
  endfunction

  // Clock formats

  function automatic atw_fine_t atw_floor_div(atw_fine_t num, atw_fine_t den);
    atw_fine_t quotient;
    quotient = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) quotient -= 1;
    return quotient;
  endfunction

  function automatic atw_fine_t atw_time_to_fine(atw_time_t t);
    atw_fine_t sec;
    atw_fine_t ns;
    atw_fine_t frac;
    sec = {80'd0, t.sec};
    ns = {98'd0, t.ns};
    frac = {96'd0, t.frac};
    return sec * ATW_FINE_PER_SEC + ns * ATW_FINE_PER_NS + frac;
  endfunction

  // Seconds wrap modulo 2^48
  function automatic atw_time_t atw_fine_to_time(atw_fine_t fine);
    atw_time_t t;
    atw_fine_t sec;
    atw_fine_t rest;
    sec = atw_floor_div(fine, ATW_FINE_PER_SEC);
    rest = fine - sec * ATW_FINE_PER_SEC;
    t.sec = sec[`ATW_SEC_W-1:0];
    t.ns = rest[32+:`ATW_NS_W];
    t.frac = rest[31:0];
    return t;
  endfunction

  function automatic atw_fine_t atw_ts_to_fine(atw_ts_t ts);
    atw_time_t t;
    t.sec = ts.sec;
    t.ns = ts.ns;
    t.frac = {ts.frac, 16'd0};
    return atw_time_to_fine(t);
  endfunction

  function automatic atw_ts_t atw_fine_to_ts(atw_fine_t fine);
    atw_time_t t;
    atw_ts_t ts;
    t = atw_fine_to_time(fine);
    ts.sec = t.sec;
    ts.ns = t.ns;
    ts.frac = t.frac[31:16];
    return ts;
  endfunction

  function automatic atw_fine_t atw_wts_to_fine(logic [`ATW_WTS_W-1:0] wts);
    atw_fine_t sec;
    atw_fine_t ns;
    sec = {80'd0, wts[`ATW_WTS_SEC]};
    ns = {96'd0, wts[`ATW_WTS_NS]};
    return sec * ATW_FINE_PER_SEC + ns * ATW_FINE_PER_NS;
  endfunction

  function automatic logic [`ATW_WTS_W-1:0] atw_fine_to_wts(atw_fine_t fine);
    atw_time_t t;
    t = atw_fine_to_time(fine);
    return {t.sec, 2'b00, t.ns};
  endfunction

  function automatic logic [`ATW_TIME_W-1:0] atw_time_pack(atw_time_t t);
    return t;
  endfunction

  function automatic atw_time_t atw_time_unpack(logic [`ATW_TIME_W-1:0] bits);
    return bits;
  endfunction

  function automatic logic [`ATW_TS_W-1:0] atw_ts_pack(atw_ts_t ts);
    return ts;
  endfunction

  function automatic atw_ts_t atw_ts_unpack(logic [`ATW_TS_W-1:0] bits);
    return bits;
  endfunction

  function automatic logic [`ATW_TIME_W-1:0] atw_offset_pack(atw_offset_t offset);
    return offset;
  endfunction

  function automatic atw_offset_t atw_offset_unpack(logic [`ATW_TIME_W-1:0] bits);
    return bits;
  endfunction

  function automatic atw_fine_t atw_ivl_to_fine(atw_ivl_t ivl);
    atw_fine_t fine;
    fine = {{64{ivl[63]}}, ivl};
    return fine <<< 16;
  endfunction

  // Floor to 2^-16 ns, saturated to the 64-bit interval
  function automatic atw_ivl_t atw_fine_to_ivl(atw_fine_t fine);
    atw_fine_t ivl;
    ivl = fine >>> 16;
    if (ivl > 128'sh7FFF_FFFF_FFFF_FFFF) return 64'sh7FFF_FFFF_FFFF_FFFF;
    if (ivl < -128'sh8000_0000_0000_0000) return -64'sh8000_0000_0000_0000;
    return ivl[63:0];
  endfunction

  // Interval from b to a, each time floored to 2^-16 ns first
  function automatic atw_ivl_t atw_ivl_between(atw_fine_t a, atw_fine_t b);
    return atw_fine_to_ivl(((a >>> 16) - (b >>> 16)) <<< 16);
  endfunction

  function automatic atw_time_t atw_time_add(atw_time_t t, atw_ivl_t ivl);
    return atw_fine_to_time(atw_time_to_fine(t) + atw_ivl_to_fine(ivl));
  endfunction

  function automatic atw_fine_t atw_time_sub(atw_time_t a, atw_time_t b);
    return atw_time_to_fine(a) - atw_time_to_fine(b);
  endfunction

  function automatic int atw_time_cmp(atw_time_t a, atw_time_t b);
    atw_fine_t diff;
    diff = atw_time_sub(a, b);
    return (diff < 0) ? -1 : (diff > 0) ? 1 : 0;
  endfunction

  function automatic atw_offset_t atw_fine_to_offset(atw_fine_t fine);
    atw_offset_t offset;
    atw_fine_t sec;
    atw_fine_t rest;
    sec = atw_floor_div(fine, ATW_FINE_PER_SEC);
    rest = fine - sec * ATW_FINE_PER_SEC;
    offset.sec = sec[`ATW_SEC_W-1:0];
    offset.ns = rest[32+:`ATW_NS_W];
    offset.frac = rest[31:0];
    return offset;
  endfunction

  function automatic atw_fine_t atw_offset_to_fine(atw_offset_t offset);
    atw_fine_t sec;
    atw_fine_t ns;
    atw_fine_t frac;
    sec = {{80{offset.sec[`ATW_SEC_W-1]}}, offset.sec};
    ns = {98'd0, offset.ns};
    frac = {96'd0, offset.frac};
    return sec * ATW_FINE_PER_SEC + ns * ATW_FINE_PER_NS + frac;
  endfunction

  function automatic atw_offset_t atw_offset_sub(atw_time_t a, atw_time_t b);
    return atw_fine_to_offset(atw_time_sub(a, b));
  endfunction

  // Timestamp rule

  // Latencies and asymmetry in 2^-16 ns; pass asymmetry 0 for every message
  // other than Sync
  function automatic atw_ts_t atw_ts_ingress(atw_time_t t, atw_ivl_t rx_lat, int phase,
                                             atw_ivl_t asymmetry);
    atw_ivl_t adjust;
    adjust = rx_lat + atw_ivl_t'(phase) * atw_ivl_t'(`ATW_PHASE_STEP) + asymmetry;
    return atw_fine_to_ts(atw_time_to_fine(t) - atw_ivl_to_fine(adjust));
  endfunction

  function automatic atw_ts_t atw_ts_egress(atw_time_t t, atw_ivl_t tx_lat, int phase);
    atw_ivl_t adjust;
    adjust = tx_lat + atw_ivl_t'(phase) * atw_ivl_t'(`ATW_PHASE_STEP);
    return atw_fine_to_ts(atw_time_to_fine(t) + atw_ivl_to_fine(adjust));
  endfunction

  // Rates

  function automatic real atw_ratio_real(int eps);
    return 1.0 + real'(eps) / 2.0 ** `ATW_RATE_SHIFT;
  endfunction

  function automatic int atw_eps_from_real(real ratio);
    real scaled;
    scaled = (ratio - 1.0) * 2.0 ** `ATW_RATE_SHIFT;
    if (scaled > 2147483647.0) return 32'sh7FFF_FFFF;
    if (scaled < -2147483648.0) return -32'sh8000_0000;
    return $rtoi(scaled + ((scaled < 0) ? -0.5 : 0.5));
  endfunction

  function automatic int atw_eps_saturate(atw_fine_t value);
    if (value > 128'sh7FFF_FFFF) return 32'sh7FFF_FFFF;
    if (value < -128'sh8000_0000) return -32'sh8000_0000;
    return value[31:0];
  endfunction

  // Low 48 bits of an interval, as the multiplier sees it
  function automatic atw_fine_t atw_operand48(atw_ivl_t value);
    return {{80{value[47]}}, value[47:0]};
  endfunction

  // floor(ivl x eps / 2^41) with ivl taken as a 48-bit multiplier operand
  function automatic atw_ivl_t atw_rate_term(atw_ivl_t ivl, int eps);
    atw_fine_t product;
    product = atw_operand48(ivl) * atw_fine_t'(eps);
    return atw_ivl_t'(product >>> `ATW_RATE_SHIFT);
  endfunction

  function automatic atw_ivl_t atw_rate_apply(atw_ivl_t ivl, int eps);
    return ivl + atw_rate_term(ivl, eps);
  endfunction

  function automatic int atw_rate_compose(int a, int b);
    atw_fine_t product;
    product = atw_fine_t'(a) * atw_fine_t'(b);
    return atw_eps_saturate(atw_fine_t'(a) + atw_fine_t'(b) + (product >>> `ATW_RATE_SHIFT));
  endfunction

  // Peer delay

  // Epsilon of dt3 / dt4 (2^-16 ns) on the divider's terms. Returns 0 when
  // the ratio must not be updated.
  function automatic bit atw_nrr_eps_check(atw_fine_t dt3, atw_fine_t dt4, output int eps);
    atw_fine_t divisor;
    atw_fine_t quotient;
    eps = 0;
    if (dt4 < (atw_fine_t'(1) <<< 8) || dt4 > (atw_fine_t'(1) <<< 56)) return 0;
    if (dt3 - dt4 >= (atw_fine_t'(1) <<< 46) || dt4 - dt3 >= (atw_fine_t'(1) <<< 46)) return 0;
    divisor = dt4 >>> 8;
    quotient = atw_floor_div((dt3 - dt4) <<< 33, divisor);
    if (quotient > 128'sh7FFF_FFFF || quotient < -128'sh8000_0000) return 0;
    eps = quotient[31:0];
    return 1;
  endfunction

  // Ratio between two exchanges, times in 2^-32 ns; 0 when not updatable
  function automatic int atw_nrr_eps(atw_fine_t t3_first, atw_fine_t t4_first,
                                     atw_fine_t t3_last, atw_fine_t t4_last);
    int eps;
    void'(atw_nrr_eps_check(atw_ivl_between(t3_last, t3_first),
                            atw_ivl_between(t4_last, t4_first), eps));
    return eps;
  endfunction

  function automatic atw_ivl_t atw_mean_link_delay(atw_fine_t t1, atw_fine_t t2, atw_fine_t t3,
                                                   atw_fine_t t4, int nrr_eps);
    atw_ivl_t initiator;
    atw_ivl_t responder;
    initiator = atw_ivl_between(t4, t1);
    responder = atw_ivl_between(t3, t2);
    return (atw_rate_apply(initiator, nrr_eps) - responder) >>> 1;
  endfunction

  // Sliding window of the last size exchanges, ratio from the oldest and
  // newest of them, 0 until two are held. The engine itself follows
  // atw_pd_port.
  class atw_nrr_window;
    int size;
    atw_fine_t t3_queue[$];
    atw_fine_t t4_queue[$];

    function new(int size);
      this.size = size;
    endfunction

    function void clear();
      t3_queue.delete();
      t4_queue.delete();
    endfunction

    function void push(atw_fine_t t3, atw_fine_t t4);
      t3_queue.push_back(t3);
      t4_queue.push_back(t4);
      while (t3_queue.size() > size) begin
        void'(t3_queue.pop_front());
        void'(t4_queue.pop_front());
      end
    endfunction

    function int eps();
      if (t3_queue.size() < 2) return 0;
      return atw_nrr_eps(t3_queue[0], t4_queue[0], t3_queue[$], t4_queue[$]);
    endfunction
  endclass

  // Published results of one initiator port. exchange() takes the four
  // times of a completed exchange and returns 1 when it is published.
  class atw_pd_port;
    int window;
    atw_ivl_t gate;
    int gate_limit;

    bit delay_valid;
    bit ratio_valid;
    atw_ivl_t delay;
    int eps;
    int outliers_in_row;
    int outliers;
    bit have_reference;
    atw_fine_t t3_reference;
    atw_fine_t t4_reference;
    int k;
    atw_ivl_t last_delay;

    // Window selector ahead of the gate (PD_SELECT); window 1 turns it off
    int select_window;
    bit select_min;
    atw_ivl_t select_history[$];

    function new(int window = 4, int gate_ns = 100, int gate_limit = 4);
      this.window = window;
      this.gate = atw_ivl_t'(gate_ns) <<< 16;
      this.gate_limit = gate_limit;
      select_window = 1;
      select_min = 0;
      outliers = 0;
      reset();
    endfunction

    // Median (lower middle) or minimum of the last select_window delays
    function atw_ivl_t select(atw_ivl_t delay_value);
      atw_ivl_t sorted[$];
      if (select_window <= 1) return delay_value;
      select_history.push_back(delay_value);
      while (select_history.size() > select_window) void'(select_history.pop_front());

      // Rank by signed compare. Verilator's sort() orders a longint queue as
      // unsigned, which puts every negative delay above the positive ones.
      foreach (select_history[i]) begin
        int position;
        position = 0;
        while (position < sorted.size() && sorted[position] <= select_history[i]) position++;
        sorted.insert(position, select_history[i]);
      end
      return select_min ? sorted[0] : sorted[(sorted.size() - 1) / 2];
    endfunction

    function void reset();
      delay_valid = 0;
      ratio_valid = 0;
      delay = 0;
      eps = 0;
      outliers_in_row = 0;
      have_reference = 0;
      k = 0;
      select_history.delete();
    endfunction

    function bit exchange(atw_fine_t t1, atw_fine_t t2, atw_fine_t t3, atw_fine_t t4);
      atw_ivl_t difference;
      int new_eps;

      atw_ivl_t chosen;
      atw_ivl_t spread;
      bit counted;
      bit spread_far;

      // Delay with the ratio published so far, then the selector
      last_delay = atw_mean_link_delay(t1, t2, t3, t4, ratio_valid ? eps : 0);
      chosen = select(last_delay);
      spread = last_delay - chosen;
      spread_far = gate != 0 && (spread > gate || -spread > gate);

      // Outlier gate
      counted = 0;
      difference = chosen - delay;
      if (delay_valid && gate != 0 && (difference > gate || -difference > gate)) begin
        outliers++;
        outliers_in_row++;
        counted = 1;
        if (outliers_in_row < gate_limit) return 0;
      end
      outliers_in_row = 0;
      delay = chosen;
      delay_valid = 1;

      // An exchange far from the chosen delay is not used for the ratio
      if (spread_far) begin
        if (!counted) outliers++;
        return 1;
      end

      // Ratio against the reference exchange
      if (!have_reference) begin
        have_reference = 1;
        t3_reference = t3;
        t4_reference = t4;
        k = 0;
        return 1;
      end
      k++;
      if (atw_nrr_eps_check(atw_ivl_between(t3, t3_reference),
                            atw_ivl_between(t4, t4_reference), new_eps)) begin
        eps = new_eps;
        ratio_valid = 1;
      end
      if (k >= window) begin
        t3_reference = t3;
        t4_reference = t4;
        k = 0;
      end
      return 1;
    endfunction
  endclass

  // Sync

  // D' = D - floor(D x n / 2^41), the link delay in LocalClock time
  function automatic atw_ivl_t atw_link_local(atw_ivl_t mean_link_delay, int nrr_eps);
    return mean_link_delay - atw_rate_term(mean_link_delay, nrr_eps);
  endfunction

  // D + floor(D x c / 2^41), the link delay in grandmaster time
  function automatic atw_ivl_t atw_link_gm(atw_ivl_t mean_link_delay, int csro);
    return mean_link_delay + atw_rate_term(mean_link_delay, csro);
  endfunction

  function automatic atw_fine_t atw_upstream_tx_time(atw_fine_t t, atw_ivl_t mean_link_delay,
                                                     int nrr_eps);
    return t - atw_ivl_to_fine(atw_link_local(mean_link_delay, nrr_eps));
  endfunction

  function automatic int atw_rate_ratio(int csro, int nrr_eps);
    return atw_rate_compose(csro, nrr_eps);
  endfunction

  // origin is preciseOriginTimestamp (or originTimestamp of a one-step Sync)
  // and corr the sum of the correctionFields of Sync and Follow_Up
  function automatic atw_offset_t atw_offset_sample(atw_fine_t dom_ingress, atw_fine_t origin,
                                                    atw_ivl_t corr, atw_ivl_t mean_link_delay,
                                                    int csro);
    atw_ivl_t link;
    atw_fine_t offset;
    link = atw_link_gm(mean_link_delay, csro);
    offset = dom_ingress - (origin + atw_ivl_to_fine(corr) + atw_ivl_to_fine(link));

    // Clear the fraction below 2^-16 ns
    return atw_fine_to_offset((offset >>> 16) <<< 16);
  endfunction

  // A pair makes no sample when the origin nanoseconds are out of range or
  // the corrections and link delay reach 2^29 ns
  function automatic bit atw_sample_allowed(logic [`ATW_WTS_W-1:0] origin, atw_ivl_t corr,
                                            atw_ivl_t mean_link_delay, int csro);
    atw_fine_t total;
    if (origin[`ATW_WTS_NS] >= 32'd1_000_000_000) return 0;
    total = atw_fine_t'(corr) + atw_fine_t'(atw_link_gm(mean_link_delay, csro));
    return total < (atw_fine_t'(1) <<< 45) && -total < (atw_fine_t'(1) <<< 45);
  endfunction

  function automatic atw_ivl_t atw_relay_corr(atw_ivl_t received_corr, int rr_eps,
                                              atw_fine_t egress, atw_fine_t upstream_tx_time);
    return received_corr + atw_rate_apply(atw_ivl_between(egress, upstream_tx_time), rr_eps);
  endfunction

  // Relayed correctionField with R = egress - ingress + D'
  function automatic atw_ivl_t atw_relay_corr_spec(atw_ivl_t received_corr, int rr_eps,
                                                   int nrr_eps, atw_ivl_t mean_link_delay,
                                                   atw_fine_t egress, atw_fine_t ingress);
    atw_ivl_t residence;
    residence = atw_ivl_between(egress, ingress) + atw_link_local(mean_link_delay, nrr_eps);
    return received_corr + atw_rate_apply(residence, rr_eps);
  endfunction

  // Servo

  typedef enum int {
    ATW_SERVO_DROPPED,
    ATW_SERVO_REJECTED,
    ATW_SERVO_STEPPED,
    ATW_SERVO_TO_ACQUIRE,
    ATW_SERVO_ADJUSTED
  } atw_servo_result_e;

  // The loop runs in doubles on offsets in 2^-16 ns (e). The step value is
  // kept exact because a step from 0 s to the PTP timescale needs 79 bits.
  class atw_servo_model;
    int window_size;
    real kp;
    real ki;
    real step_threshold_e;
    real freq_clamp;
    real lock_threshold_e;
    real outlier_gate_e;
    int lock_count;
    int reject_limit;
    int p_hold;

    logic [1:0] state;
    bit loss_sync;
    bit unusable;
    real integrator;
    real window_e[$];
    atw_fine_t window_fine[$];
    real median_e;
    atw_fine_t median_fine;
    int run_count;
    int reject_count;
    int steps;
    int rejected;
    atw_fine_t step_value;
    longint adjust;
    bit hold_armed;

    function new();
      configure(1, real'(32'h30000), real'(32'h8000), 1000, real'(32'h100_0000), 50, 0, 8, 8);
      state = `ATW_SERVO_FREE;
      loss_sync = 0;
      p_hold = 12000;
      reset_loop();
    endfunction

    // Acts as a write of SERVO_CFG, which empties the window
    function void configure(int window, real kp, real ki, int step_threshold_ns,
                            real freq_clamp, int lock_threshold_ns, int outlier_gate_ns,
                            int lock_count, int reject_limit);
      empty_window();
      window_size = (window == 3 || window == 5) ? window : 1;
      this.kp = kp;
      this.ki = ki;
      step_threshold_e = real'(step_threshold_ns) * 65536.0;
      this.freq_clamp = freq_clamp;
      lock_threshold_e = real'(lock_threshold_ns) * 65536.0;
      outlier_gate_e = real'(outlier_gate_ns) * 65536.0;
      this.lock_count = lock_count;
      this.reject_limit = reject_limit;
    endfunction

    function void empty_window();
      window_e.delete();
      window_fine.delete();
    endfunction

    function void reset_loop();
      integrator = 0.0;
      adjust = 0;
      unusable = 0;
      run_count = 0;
      reject_count = 0;
      median_e = 0.0;
      hold_armed = 0;
      empty_window();
    endfunction

    function void set_enable(bit on);
      if (!on) begin
        state = `ATW_SERVO_FREE;
        reset_loop();
      end else if (state == `ATW_SERVO_FREE) begin
        state = `ATW_SERVO_ACQUIRE;
      end
    endfunction

    function void set_loss_sync(bit on);
      loss_sync = on;
      if (on && (state == `ATW_SERVO_ACQUIRE || state == `ATW_SERVO_LOCKED)) begin
        state = `ATW_SERVO_HOLDOVER;
        run_count = 0;
        hold_armed = 0;
        empty_window();
      end
    endfunction

    function void clock_stepped();
      run_count = 0;
      empty_window();
    endfunction

    // Rank floor((k - 1) / 2) in ascending order
    local function void find_median();
      int order[$];
      int k;
      k = window_e.size();
      for (int i = 0; i < k; i++) order.push_back(i);
      order.sort() with (window_e[item]);
      median_e = window_e[order[(k-1)/2]];
      median_fine = window_fine[order[(k-1)/2]];
    endfunction

    function atw_servo_result_e sample(atw_offset_t offset);
      atw_fine_t fine;
      real e;
      real x;
      real p_term;
      real limit;
      bit is_large;

      // Drop in free-run and in holdover while the flag is set
      if (state == `ATW_SERVO_FREE) return ATW_SERVO_DROPPED;
      if (state == `ATW_SERVO_HOLDOVER) begin
        if (loss_sync) return ATW_SERVO_DROPPED;
        state = `ATW_SERVO_ACQUIRE;
      end
      if (loss_sync) return ATW_SERVO_DROPPED;

      // Form e, floor of the offset in 2^-16 ns
      fine = atw_offset_to_fine(offset);
      e = $floor(real'(offset.sec) * 1.0e9 * 65536.0 + real'(offset.ns) * 65536.0 +
                 real'(offset.frac) / 65536.0);

      // Outlier gate in the locked state
      if (state == `ATW_SERVO_LOCKED && outlier_gate_e != 0.0 && window_e.size() != 0 &&
          ((e - median_e > outlier_gate_e) || (median_e - e > outlier_gate_e))) begin
        rejected++;
        reject_count++;
        if (reject_limit != 0 && reject_count >= reject_limit) begin
          unusable = 1;
          reject_count = 0;
          run_count = 0;
          empty_window();
          state = `ATW_SERVO_ACQUIRE;
        end
        return ATW_SERVO_REJECTED;
      end
      reject_count = 0;
      unusable = 0;

      // Window and median
      window_e.push_back(e);
      window_fine.push_back(fine);
      while (window_e.size() > window_size) begin
        void'(window_e.pop_front());
        void'(window_fine.pop_front());
      end
      find_median();

      // Step or return to acquire on a large median
      is_large = (median_fine >= ATW_FINE_PER_SEC) || (median_fine < -ATW_FINE_PER_SEC) ||
              (median_e > step_threshold_e) || (-median_e > step_threshold_e);
      if (is_large) begin
        run_count = 0;
        if (state == `ATW_SERVO_LOCKED) begin
          state = `ATW_SERVO_ACQUIRE;
          return ATW_SERVO_TO_ACQUIRE;
        end
        step_value = -median_fine;
        steps++;
        empty_window();
        return ATW_SERVO_STEPPED;
      end

      // PI loop
      x = median_e;
      if (x > 140737488355327.0) x = 140737488355327.0;
      if (x < -140737488355328.0) x = -140737488355328.0;
      p_term = kp * x;
      limit = freq_clamp * 65536.0;
      integrator = integrator - ki * x;
      if (integrator > limit) integrator = limit;
      if (integrator < -limit) integrator = -limit;
      adjust = longint'($floor((integrator - p_term) / 65536.0));
      if (adjust > longint'(freq_clamp)) adjust = longint'(freq_clamp);
      if (adjust < -longint'(freq_clamp)) adjust = -longint'(freq_clamp);

      // Lock
      if (median_e < lock_threshold_e && -median_e < lock_threshold_e) run_count++;
      else run_count = 0;
      if (state == `ATW_SERVO_ACQUIRE && run_count >= lock_count) state = `ATW_SERVO_LOCKED;
      hold_armed = (p_hold != 0);
      return ATW_SERVO_ADJUSTED;
    endfunction

    // Drop the proportional term once P_HOLD has run out
    function bit hold_expired();
      if (!hold_armed) return 0;
      hold_armed = 0;
      if (state != `ATW_SERVO_ACQUIRE && state != `ATW_SERVO_LOCKED) return 0;
      adjust = longint'($floor(integrator / 65536.0));
      if (adjust > longint'(freq_clamp)) adjust = longint'(freq_clamp);
      if (adjust < -longint'(freq_clamp)) adjust = -longint'(freq_clamp);
      return 1;
    endfunction
  endclass

  `include "ref/atw_ref_onestep.svh"
  `include "ref/atw_ref_monio.svh"
  `include "ref/atw_ref_robust.svh"
  `include "ref/atw_ref_bmca.svh"
  `include "ref/atw_ref_sizes.svh"
  `include "ref/atw_ref_flood.svh"

endpackage
