// Pdelay_Req flood from the neighbour

int pdelay_flood_sent;
bit pdelay_flood_active;
int pdelay_flood_resps;

// Count the Pdelay_Resp frames that leave port 1 during the flood
task automatic pdelay_flood_monitor();
  atw_bytes_t frame;
  longint cycle;
  int phase;
  real edge_ns;
  real depart_ns;
  atw_fine_t tod[ND];
  atw_parsed_t parsed;
  bit err;
  forever begin
    review_next_tx(1, frame, cycle, phase, edge_ns, depart_ns, tod, err);
    if (err || !pdelay_flood_active) continue;
    parsed = atw_parse(frame);
    if (parsed.is_ptp && parsed.msg.msg_type == `ATW_MSG_PDELAY_RESP) pdelay_flood_resps++;
  end
endtask

// Send valid Pdelay_Req frames back to back until the given time
task automatic pdelay_flood_send(real until_ns);
  logic [15:0] seq;
  atw_msg_t req;
  real depart;
  seq = 16'd5000;
  while (now_ns() < until_ns) begin
    seq++;
    req = partner.new_msg(`ATW_MSG_PDELAY_REQ);
    req.seq = seq;
    partner.send_raw(partner.frame_of(req), 0, 0.0, depart);
    pdelay_flood_sent++;
    wait_until_ns(link[1].up.free_ns - link[1].up.delay_ns);
  end
endtask

task automatic test_pdelay_flood();
  localparam int SPACING = 2000;
  localparam int MAC_FRAMES = 60;
  localparam real FLOOD_NS = 2.0e6;
  logic [31:0] drop_before;
  logic [31:0] drop_after;
  logic [31:0] resp_before;
  logic [31:0] resp_after;
  logic [31:0] req_before;
  logic [31:0] req_after;
  int syncs_before;
  int follow_ups_before;
  int mac_before;
  int syncs;
  int follow_ups;
  int mac_sent;
  int resp_limit;
  real flood_end;
  start_watchdog(4_000_000);
  hops = 1;
  build_line(1, 100.0);
  set_oscillator(inst[0].osc, 50.0, 0.0);
  power_up(1);
  configure(0);

  // Give MAC frames a fair share and space the responses on port 1
  apb_write(0, PORT_REG(1, 'h208), 2);
  apb_write(0, PORT_REG(1, 'h20C), SPACING);
  apb_expect(0, PORT_REG(1, 'h208), 2, "MAC_FAIR");
  apb_expect(0, PORT_REG(1, 'h20C), SPACING, "PD_RESP_SPACING");
  gm.run();
  partner.run();
  wait_ns(20.0 * SYNC_NS);

  // Flood port 1 while MAC frames wait
  apb_read(0, PORT_REG(1, 'h240), drop_before);
  apb_read(0, PD_PORT(1, 'h28), resp_before);
  apb_read(0, PD_PORT(1, 'h24), req_before);
  syncs_before = partner.syncs_seen;
  follow_ups_before = partner.follow_ups_seen;
  mac_before = inst[0].mac_frames_checked[1];
  pdelay_flood_sent = 0;
  pdelay_flood_resps = 0;
  pdelay_flood_active = 1;
  fork
    pdelay_flood_monitor();
  join_none
  flood_end = now_ns() + FLOOD_NS;
  $display("pdelay_flood: %0.1f ms of back-to-back Pdelay_Req with %0d MAC frames queued", FLOOD_NS / 1.0e6, MAC_FRAMES);
  mac_traffic(0, 1, MAC_FRAMES, 1518);
  pdelay_flood_send(flood_end);

  // Count what left the port during the flood
  pdelay_flood_active = 0;
  syncs = partner.syncs_seen - syncs_before;
  follow_ups = partner.follow_ups_seen - follow_ups_before;
  mac_sent = inst[0].mac_frames_checked[1] - mac_before;
  apb_read(0, PORT_REG(1, 'h240), drop_after);
  apb_read(0, PD_PORT(1, 'h28), resp_after);
  apb_read(0, PD_PORT(1, 'h24), req_after);
  resp_limit = int'(FLOOD_NS / (real'(SPACING) * 12.5)) + 3;
  $display("pdelay_flood: %0d requests sent, RX_REQ +%0d, TX_RESP +%0d, RESP_DROP +%0d, %0d Pdelay_Resp on PHY TX (limit %0d)",
           pdelay_flood_sent, req_after - req_before, resp_after - resp_before,
           drop_after - drop_before, pdelay_flood_resps, resp_limit);
  $display("pdelay_flood: during the flood %0d Syncs, %0d Follow_Ups and %0d of %0d MAC frames left port 1",
           syncs, follow_ups, mac_sent, MAC_FRAMES);
  if (syncs < int'(0.8 * FLOOD_NS / SYNC_NS)) inst[0].error($sformatf("only %0d Syncs left port 1 during the flood", syncs));
  if (follow_ups < int'(0.8 * FLOOD_NS / SYNC_NS)) inst[0].error($sformatf("only %0d Follow_Ups left port 1 during the flood", follow_ups));
  if (mac_sent < MAC_FRAMES) inst[0].error($sformatf("only %0d of %0d MAC frames left port 1 during the flood", mac_sent, MAC_FRAMES));
  if (drop_after - drop_before == 0) inst[0].error("RESP_DROP did not count");
  if (pdelay_flood_resps > resp_limit) inst[0].error($sformatf("%0d Pdelay_Resp sent, spacing allows %0d", pdelay_flood_resps, resp_limit));
  if (pdelay_flood_resps == 0) inst[0].error("no Pdelay_Resp sent during the flood");
  if (int'(drop_after - drop_before) < int'(req_after - req_before) / 2) begin
    inst[0].error($sformatf("RESP_DROP +%0d for %0d requests received", drop_after - drop_before, req_after - req_before));
  end

  // Let the port drain
  wait_mac_idle(0, 1, 1.0e6);
  wait_ns(5.0 * SYNC_NS);
  finish(1);
endtask
