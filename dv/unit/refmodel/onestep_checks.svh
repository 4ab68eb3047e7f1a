// One-step and transparent-clock edit checks

  task automatic test_onestep_edits();
    logic [79:0] origin;
    atw_ivl_t corr;
    atw_fine_t departure;
    atw_tc_frame_t info;
    atw_msg_t msg;
    atw_bytes_t frame;
    atw_bytes_t edited;
    atw_parsed_t parsed;
    $display("onestep: edit arithmetic");

    // Worked by hand: 0.75 ns below a second boundary, then on it
    departure = atw_fine_t'(1_700_000_000) * ATW_FINE_PER_SEC + atw_fine_t'(999_999_999) * ATW_FINE_PER_NS +
                (ATW_FINE_PER_NS * 3) / 4;
    atw_onestep_origin(departure, origin, corr);
    check(origin == {48'd1_700_000_000, 32'd999_999_999} && corr == 49152, "one-step origin below the boundary");
    atw_onestep_origin(departure + ATW_FINE_PER_NS / 4, origin, corr);
    check(origin == {48'd1_700_000_001, 32'd0} && corr == 0, "one-step origin on the boundary");

    // Pdelay_Resp with t2 = 100.5 ns and t3 = 2100.25 ns
    atw_onestep_pdelay_resp(ATW_FINE_PER_NS * 201 / 2, ATW_FINE_PER_NS * 8401 / 4, origin, corr);
    check(origin == {48'd0, 32'd100} && corr == 2000 * 65536 + 16384, "one-step Pdelay_Resp fields");

    // Residence of 1 ms at a rateRatio of 1 ppm, worked in integers
    check(atw_tc_corr(0, ATW_FINE_PER_NS * 1_000_000, 0, 2199023, 0, 0) == 64'd65536065535,
          "transit correction scaled by 1 ppm");
    check(atw_tc_corr(64'h0000_FFFF_FFFF_0000, ATW_FINE_PER_NS, 0, 0, 1, 7) == 64'h0001_0000_0000_0007,
          "transit correction carries across words and adds the link delay");
    check(atw_tc_corr(-64'sd65536, ATW_FINE_PER_NS * 2, 0, 0, 0, 0) == 64'd65536,
          "transit correction wraps through zero");

    // Example of RFC 1624, section 4: the result 0 is sent as 0xFFFF
    check(atw_csum_update(16'hDD2F, 64'h5555, 64'h3285) == 16'hFFFF, "RFC 1624 example");
    check(atw_csum_update(16'h0000, 64'h5555, 64'h3285) == 16'h0000, "zero UDP checksum kept");

    // Incremental update against a full recount, in both IP versions, with tags
    for (int n = 0; n < 200; n++) begin
      atw_frame_cfg_t cfg;
      atw_ivl_t new_corr;
      bit bad;
      msg = random_msg((n % 2) ? `ATW_MSG_SYNC : `ATW_MSG_DELAY_REQ);
      msg.version = `ATW_VERSION_PTP;
      cfg = atw_frame_default((n % 3 == 0) ? ATW_ENC_IPV6 : ATW_ENC_IPV4);
      frame = atw_frame_bytes(msg, cfg);
      info = atw_tc_classify(frame, 2'd1);
      new_corr = random64();
      bad = (n % 7 == 0);
      edited = atw_tc_edit_frame(frame, info, new_corr, bad);
      parsed = atw_parse(edited);
      check(info.edit && info.udp && parsed.udp_csum_ok && parsed.fcs_ok == !bad &&
            parsed.msg.corr == new_corr, $sformatf("transit edit %0d keeps the checksums", n));
    end

    // Edit rules of TC_CFG
    msg = atw_msg_default(`ATW_MSG_SYNC);
    frame = atw_frame_bytes(msg, atw_frame_default(ATW_ENC_L2));
    info = atw_tc_classify(frame, 2'd1);
    check(!info.edit, "layer-2 Sync left alone by the end-to-end clock");
    info = atw_tc_classify(frame, 2'd2);
    check(info.edit && info.add_link, "layer-2 Sync edited by the peer-to-peer clock");
    frame = atw_frame_bytes(msg, atw_frame_default(ATW_ENC_IPV4));
    info = atw_tc_classify(frame, 2'd1);
    check(info.edit && !info.add_link && info.udp, "UDP Sync edited by the end-to-end clock");
    msg = atw_msg_default(`ATW_MSG_DELAY_REQ);
    frame = atw_frame_bytes(msg, atw_frame_default(ATW_ENC_IPV6));
    info = atw_tc_classify(frame, 2'd2);
    check(!info.edit, "UDP Delay_Req left alone by the peer-to-peer clock");
    info = atw_tc_classify(frame, 2'd1);
    check(info.edit, "UDP Delay_Req edited by the end-to-end clock");
    msg = atw_msg_default(`ATW_MSG_FOLLOW_UP);
    frame = atw_frame_bytes(msg, atw_frame_default(ATW_ENC_IPV4));
    info = atw_tc_classify(frame, 2'd3);
    check(!info.edit, "Follow_Up never edited");
  endtask
