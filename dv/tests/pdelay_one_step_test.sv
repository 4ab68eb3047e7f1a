// One-step and two-step peer delay responders (DR-9) and a repeated Pdelay_Req

task automatic pdelay_one_step_counts(int p, output logic [31:0] rx_req, output logic [31:0] tx_resp,
                                      output logic [31:0] repeats, output logic [31:0] follow_ups);
  apb_read(0, PD_PORT(p, 'h24), rx_req);
  apb_read(0, PD_PORT(p, 'h28), tx_resp);
  apb_read(0, PD_REQ_REPEAT(p), repeats);

  // SENT(3) counts the Pdelay_Resp_Follow_Up frames the port built
  apb_read(0, PORT_REG(p, 'h22C), follow_ups);
endtask

task automatic test_pdelay_one_step();
  logic [31:0] rx_req[2];
  logic [31:0] tx_resp[2];
  logic [31:0] repeats[2];
  logic [31:0] follow_ups[2];
  int checked_before;
  atw_msg_t req;
  real depart;
  start_watchdog(4_000_000);
  build_line(1, 120.0);
  gm.enabled = 0;
  gm.initiate_pdelay = 1;
  gm.one_step_resp = 1;
  gm.osc.set_freq_ppm(80.0);
  partner.osc.set_freq_ppm(-60.0);
  set_oscillator(inst[0].osc, 20.0, 0.0);
  link[0].set_delay(120.0, 0.0);
  link[1].set_delay(350.0, 0.0);
  gm.link_mean_ns = 120.0;
  partner.link_mean_ns = 350.0;
  power_up(1);
  configure(0);
  gm.run();
  partner.run();

  // The initiator takes a one-step responder on port 0 and a two-step one on port 1
  $display("pdelay_one_step: one-step responder on port 0, two-step on port 1");
  wait_ns(10.0 * PDELAY_NS);
  for (int p = 0; p < 2; p++) begin
    if (inst[0].pd_hist[p].size() == 0) begin
      inst[0].error($sformatf("port %0d completed no peer delay exchange as initiator", p));
    end
    check_pdelay_registers(0, p);
  end

  // Port 1 answers one-step from now on, and the partner measures it
  $display("pdelay_one_step: port 1 responder one-step");
  apb_write(0, PD_PORT_CFG(1), 32'h1);
  apb_expect(0, PD_PORT_CFG(1), 32'h1, "PORT_CFG(1)");
  wait_ns(2.0 * PDELAY_NS);
  pdelay_one_step_counts(1, rx_req[0], tx_resp[0], repeats[0], follow_ups[0]);
  checked_before = partner.pd_checked;
  wait_ns(8.0 * PDELAY_NS);
  pdelay_one_step_counts(1, rx_req[1], tx_resp[1], repeats[1], follow_ups[1]);
  $display("pdelay_one_step: port 1 RX_REQ +%0d, TX_RESP +%0d, Pdelay_Resp_Follow_Up +%0d, partner checks +%0d",
           rx_req[1] - rx_req[0], tx_resp[1] - tx_resp[0], follow_ups[1] - follow_ups[0],
           partner.pd_checked - checked_before);
  if (partner.pd_checked - checked_before < 5) begin
    inst[0].error($sformatf("partner checked %0d one-step exchanges, expected at least 5",
                            partner.pd_checked - checked_before));
  end
  if (tx_resp[1] == tx_resp[0]) inst[0].error("port 1 sent no one-step Pdelay_Resp");
  if (follow_ups[1] != follow_ups[0]) begin
    inst[0].error($sformatf("port 1 built %0d Pdelay_Resp_Follow_Up frames while one-step",
                            follow_ups[1] - follow_ups[0]));
  end
  for (int p = 0; p < 2; p++) check_pdelay_registers(0, p);

  // The same Pdelay_Req twice is answered once
  $display("pdelay_one_step: repeated Pdelay_Req on port 1");
  req = partner.new_msg(`ATW_MSG_PDELAY_REQ);
  req.seq = 16'hBEEF;
  pdelay_one_step_counts(1, rx_req[0], tx_resp[0], repeats[0], follow_ups[0]);
  partner.send_raw(partner.frame_of(req), 0, 0.0, depart);
  wait_ns(5000.0);
  partner.send_raw(partner.frame_of(req), 0, 0.0, depart);
  wait_ns(5000.0);
  pdelay_one_step_counts(1, rx_req[1], tx_resp[1], repeats[1], follow_ups[1]);
  $display("pdelay_one_step: REQ_REPEAT +%0d, RX_REQ +%0d, TX_RESP +%0d", repeats[1] - repeats[0],
           rx_req[1] - rx_req[0], tx_resp[1] - tx_resp[0]);
  if (repeats[1] - repeats[0] != 1) begin
    inst[0].error($sformatf("REQ_REPEAT moved by %0d, expected 1", repeats[1] - repeats[0]));
  end
  if (rx_req[1] - rx_req[0] < 2) inst[0].error("port 1 counted fewer than two Pdelay_Req");
  if (tx_resp[1] - tx_resp[0] != rx_req[1] - rx_req[0] - 1) begin
    inst[0].error($sformatf("port 1 answered %0d of %0d Pdelay_Req with one repeat",
                            tx_resp[1] - tx_resp[0], rx_req[1] - rx_req[0]));
  end
  finish(1);
endtask
