// One-step and transparent-clock edits

  // Byte offset of correctionField inside the PTP header
  localparam int ATW_CORR_OFFSET = 8;

  // Grandmaster one-step Sync: whole ns in originTimestamp, the rest in correctionField
  function automatic void atw_onestep_origin(atw_fine_t departure, output logic [79:0] origin,
                                             output atw_ivl_t corr);
    origin = atw_fine_to_wts(departure);
    corr = atw_ivl_between(departure, atw_wts_to_fine(origin));
  endfunction

  // Edit rule: correctionField + (departure - reference) x (1 + rate x 2^-41)
  function automatic atw_ivl_t atw_onestep_edit(atw_ivl_t corr, atw_fine_t departure,
                                                atw_fine_t reference, int rate_eps);
    return corr + atw_rate_apply(atw_ivl_between(departure, reference), rate_eps);
  endfunction

  // Relayed one-step Sync, with upstreamTxTime as the reference
  function automatic atw_ivl_t atw_onestep_relay(atw_ivl_t received_corr, int rr_eps, int nrr_eps,
                                                 atw_ivl_t mean_link_delay, atw_fine_t departure,
                                                 atw_fine_t ingress);
    atw_fine_t upstream;
    upstream = atw_upstream_tx_time(ingress, mean_link_delay, nrr_eps);
    return atw_onestep_edit(received_corr, departure, upstream, rr_eps);
  endfunction

  // One-step Pdelay_Resp: t2 in whole ns, t3 - t2 (whole ns) in correctionField
  function automatic void atw_onestep_pdelay_resp(atw_fine_t t2, atw_fine_t t3,
                                                  output logic [79:0] receipt,
                                                  output atw_ivl_t corr);
    receipt = atw_fine_to_wts(t2);
    corr = atw_ivl_between(t3, atw_wts_to_fine(receipt));
  endfunction

  // Transit frame as the egress editor classifies it
  typedef struct {
    bit          edit;
    bit          add_link;
    bit          udp;
    bit          ipv6;
    int          ip_first;
    int          udp_first;
    int          ptp_offset;
    logic [3:0]  msg_type;
    logic [3:0]  major_sdo;
    logic [7:0]  domain_num;
    atw_ivl_t    corr;
    logic [15:0] csum;
  } atw_tc_frame_t;

  // Find the PTP header behind up to two tags and decide whether TC_CFG edits it
  function automatic atw_tc_frame_t atw_tc_classify(atw_bytes_t frame, logic [1:0] tc_cfg);
    atw_tc_frame_t info;
    logic [15:0] ethertype;
    logic [15:0] fragment;
    int position;
    int tags;
    int end_of_data;
    bit located;
    info = '{default: 0};
    end_of_data = frame.size() - 4;
    position = 12;
    tags = 0;
    located = 0;
    ethertype = atw_get(frame, position, 2);
    while ((ethertype == `ATW_ETHERTYPE_VLAN || ethertype == `ATW_ETHERTYPE_QINQ) && tags < 2) begin
      position += 4;
      tags++;
      ethertype = atw_get(frame, position, 2);
    end
    position += 2;
    info.ip_first = position;

    // Locate the message
    case (ethertype)
      `ATW_ETHERTYPE_PTP: begin
        info.ptp_offset = position;
        located = 1;
      end
      `ATW_ETHERTYPE_IPV4: begin
        fragment = atw_get(frame, position + 6, 2);
        if (atw_get(frame, position, 1) == 8'h45 && !fragment[13] && fragment[12:0] == 0 &&
            atw_get(frame, position + 9, 1) == 17) begin
          info.udp = 1;
          info.udp_first = position + 20;
        end
      end
      `ATW_ETHERTYPE_IPV6: begin
        if (atw_get(frame, position, 1) >> 4 == 6 && atw_get(frame, position + 6, 1) == 17) begin
          info.udp = 1;
          info.ipv6 = 1;
          info.udp_first = position + 40;
        end
      end
      default: ;
    endcase
    if (info.udp && atw_get(frame, info.udp_first + 2, 2) == `ATW_UDP_EVENT) begin
      info.ptp_offset = info.udp_first + 8;
      info.csum = atw_get(frame, info.udp_first + 6, 2);
      located = 1;
    end
    if (!located || info.ptp_offset + 34 > end_of_data) return info;

    // Apply the edit rules of TC_CFG
    info.msg_type = frame[info.ptp_offset][3:0];
    info.major_sdo = frame[info.ptp_offset][7:4];
    info.domain_num = frame[info.ptp_offset+4];
    info.corr = atw_get(frame, info.ptp_offset + ATW_CORR_OFFSET, 8);
    if (frame[info.ptp_offset+1][3:0] != `ATW_VERSION_PTP) return info;
    if (info.msg_type == `ATW_MSG_SYNC) begin
      info.edit = info.udp ? (tc_cfg != 0) : tc_cfg[1];
      info.add_link = tc_cfg[1];
    end else if (info.msg_type == `ATW_MSG_DELAY_REQ) begin
      info.edit = info.udp && tc_cfg[0];
    end
    return info;
  endfunction

  // New correctionField of a transit frame, modulo 2^64
  function automatic atw_ivl_t atw_tc_corr(atw_ivl_t old_corr, atw_fine_t egress,
                                           atw_fine_t ingress, int rr_eps, bit add_link,
                                           atw_ivl_t link_delay);
    atw_ivl_t result;
    result = old_corr + atw_rate_apply(atw_ivl_between(egress, ingress), rr_eps);
    if (add_link) result += link_delay;
    return result;
  endfunction

  // Ones'-complement sum of two 16-bit words
  function automatic logic [15:0] atw_ones_add(logic [15:0] a, logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  // Incremental checksum update of RFC 1624 over the four correctionField words
  function automatic logic [15:0] atw_csum_update(logic [15:0] csum, logic [63:0] old_value,
                                                  logic [63:0] new_value);
    logic [15:0] sum;
    if (csum == 16'h0000) return csum;
    sum = ~csum;
    for (int w = 0; w < 4; w++) begin
      sum = atw_ones_add(sum, ~old_value[16*w+:16]);
      sum = atw_ones_add(sum, new_value[16*w+:16]);
    end
    sum = ~sum;
    return (sum == 16'h0000) ? 16'hFFFF : sum;
  endfunction

  // Expected egress bytes of an edited frame. A frame that came with a bad
  // FCS leaves with bit 0 of the new FCS inverted.
  function automatic atw_bytes_t atw_tc_edit_frame(atw_bytes_t frame, atw_tc_frame_t info,
                                                   atw_ivl_t new_corr, bit fcs_bad);
    atw_bytes_t body;
    logic [31:0] fcs;
    logic [15:0] csum;
    for (int i = 0; i < frame.size() - 4; i++) body.push_back(frame[i]);
    for (int i = 0; i < 8; i++) begin
      body[info.ptp_offset+ATW_CORR_OFFSET+i] = new_corr[8*(7-i)+:8];
    end
    if (info.udp) begin
      csum = atw_csum_update(info.csum, info.corr, new_corr);
      body[info.udp_first+6] = csum[15:8];
      body[info.udp_first+7] = csum[7:0];
    end
    fcs = atw_crc32(body) ^ (fcs_bad ? 32'h1 : 32'h0);
    for (int i = 0; i < 4; i++) body.push_back(fcs[8*i+:8]);
    return body;
  endfunction
