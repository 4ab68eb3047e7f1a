// One-step Sync requests of the sync engine

localparam int ONE_STEP_PORT = 1;

typedef enum int {
  ONE_STEP_RELAY,
  ONE_STEP_GM
} one_step_mode_e;

one_step_mode_e one_step_mode;
bit one_step_watch;
int one_step_checked;
int one_step_two_step_syncs;
int one_step_fu_seen;
bit one_step_seq_valid;
logic [15:0] one_step_last_seq;
bit one_step_seq_two_step[logic [15:0]];

// Correction and body posted with the Sync request of the watched port, from the engine's body writer
logic [`ATW_BODY_W-1:0] one_step_body;
logic [63:0] one_step_corr;

// Compare one taken Sync request of the relay with the relay model of instance 0
function automatic void one_step_check_relay(logic [`ATW_TXREQ_W-1:0] request,
                                            logic [`ATW_BODY_W-1:0] posted_body,
                                            logic [63:0] posted_corr);
  logic [`ATW_BODY_W-1:0] body;
  atw_fine_t origin;
  atw_fine_t ref_time;
  atw_ivl_t corr;
  int rate;
  atw_accepted_t entry;
  bit matched;
  string detail;

  body = posted_body;
  if (!request[`ATW_Q_HAS_BODY]) inst[0].error("relayed one-step Sync without a body");
  origin = atw_wts_to_fine(body[`ATW_B_ORIGIN]);
  ref_time = atw_ts_to_fine(atw_ts_unpack(request[`ATW_Q_REF]));
  corr = atw_ivl_t'(posted_corr);
  rate = int'(request[`ATW_Q_RATE]);
  if (request[`ATW_Q_ORIGIN_NOW]) inst[0].error("relayed one-step Sync asks for the origin at departure");
  if (body[`ATW_B_CSRO] != request[`ATW_Q_RATE]) begin
    inst[0].error($sformatf("one-step Sync body cumulativeScaledRateOffset %0d, RATE %0d",
                            int'(body[`ATW_B_CSRO]), rate));
  end
  if (!inst[0].accepted.exists(request[`ATW_Q_DOMAIN_NUM]) ||
      !inst[0].accepted[request[`ATW_Q_DOMAIN_NUM]].exists(origin)) begin
    inst[0].error($sformatf("one-step Sync relays origin %0d that the model did not accept", origin >>> 16));
    return;
  end
  entry = inst[0].accepted[request[`ATW_Q_DOMAIN_NUM]][origin];
  if (corr != entry.corr) begin
    inst[0].error($sformatf("one-step Sync CORR %0d, model %0d (2^-16 ns)", corr, entry.corr));
  end

  // Any peer delay state of the last few exchanges may be in force
  matched = 0;
  detail = "";
  for (int i = entry.pd.size() - 1; i >= 0 && !matched; i--) begin
    int rr;
    atw_fine_t ref_model;
    atw_fine_t depart;
    atw_ivl_t edited;
    atw_ivl_t two_step;
    rr = atw_rate_ratio(entry.csro, entry.pd[i].nrr_eps);
    ref_model = atw_upstream_tx_time(entry.t_in, entry.pd[i].mld, entry.pd[i].nrr_eps);

    // The editor formula must give the two-step relay correction at any departure
    depart = entry.t_in + atw_ivl_to_fine(atw_ivl_t'($urandom_range(20000, 1000)) <<< 16);
    edited = corr + atw_rate_apply(atw_ivl_between(depart, ref_time), rate);
    two_step = atw_relay_corr_spec(entry.corr, rr, entry.pd[i].nrr_eps, entry.pd[i].mld, depart,
                                   entry.t_in);
    if (rr == rate && ref_time - ref_model <= TOLERANCE_LSB && ref_model - ref_time <= TOLERANCE_LSB
        && edited - two_step <= TOLERANCE_LSB && two_step - edited <= TOLERANCE_LSB) begin
      matched = 1;
    end else begin
      detail = {detail, $sformatf(" [RATE %0d model %0d, REF diff %0d, edited diff %0d]", rate, rr,
                                  ref_time - ref_model, edited - two_step)};
    end
  end
  one_step_checked++;
  if (!matched) inst[0].error($sformatf("one-step Sync request differs from the relay model:%s", detail));
endfunction

// A grandmaster Sync needs its body for the Follow_Up information TLV, with zero fields
function automatic void one_step_check_gm(logic [`ATW_TXREQ_W-1:0] request,
                                          logic [`ATW_BODY_W-1:0] posted_body,
                                          logic [63:0] posted_corr);
  if (!request[`ATW_Q_ORIGIN_NOW]) inst[0].error("grandmaster one-step Sync without origin at departure");
  if (!request[`ATW_Q_HAS_BODY]) inst[0].error("grandmaster one-step Sync without a body");
  if (posted_corr != 0 || request[`ATW_Q_REF] != 0 || request[`ATW_Q_RATE] != 0 || posted_body != 0) begin
    inst[0].error("grandmaster one-step Sync with a non-zero correction, REF, RATE or body");
  end
  one_step_checked++;
endfunction

// Watch the Sync and Follow_Up requests that port 1 takes from the sync engine
task automatic one_step_monitor();
  forever begin
    logic [`ATW_TXREQ_W-1:0] request;
    logic [15:0] flags;
    logic [15:0] seq;
    @(negedge clk[0]);
    if (!one_step_watch) continue;
    if (g_node[0].dut.u_sync.u_tx.u_stage.load && !g_node[0].dut.u_sync.u_tx.u_stage.busy
        && g_node[0].dut.u_sync.u_tx.u_stage.load_port == ONE_STEP_PORT
        && g_node[0].dut.u_sync.u_tx.u_stage.load_line == `ATW_TXQ_SYNC) begin
      one_step_body = g_node[0].dut.u_sync.u_tx.u_stage.load_body;
      one_step_corr = g_node[0].dut.u_sync.u_tx.u_stage.load_corr;
    end
    if (g_node[0].dut.sy_sync_valid[ONE_STEP_PORT] && g_node[0].dut.sy_sync_ready[ONE_STEP_PORT]) begin
      request = g_node[0].dut.sy_sync_data[ONE_STEP_PORT*`ATW_TXREQ_W+:`ATW_TXREQ_W];
      flags = request[`ATW_Q_FLAGS];
      seq = request[`ATW_Q_SEQ];
      if (one_step_seq_valid && seq != one_step_last_seq + 16'd1) begin
        inst[0].error($sformatf("Sync sequenceId %0d after %0d", seq, one_step_last_seq));
      end
      one_step_seq_valid = 1;
      one_step_last_seq = seq;
      one_step_seq_two_step[seq] = !request[`ATW_Q_ONE_STEP];
      if (request[`ATW_Q_ONE_STEP] == flags[`ATW_FLAG_TWO_STEP]) begin
        inst[0].error($sformatf("Sync seq %0d with ONE_STEP %0b and twoStepFlag %0b", seq,
                                request[`ATW_Q_ONE_STEP], flags[`ATW_FLAG_TWO_STEP]));
      end
      if (!request[`ATW_Q_ONE_STEP]) begin
        one_step_two_step_syncs++;
      end else if (one_step_mode == ONE_STEP_RELAY) begin
        one_step_check_relay(request, one_step_body, one_step_corr);
      end else begin
        one_step_check_gm(request, one_step_body, one_step_corr);
      end
    end
    if (g_node[0].dut.sy_fu_valid[ONE_STEP_PORT] && g_node[0].dut.sy_fu_ready[ONE_STEP_PORT]) begin
      request = g_node[0].dut.sy_fu_data[ONE_STEP_PORT*`ATW_TXREQ_W+:`ATW_TXREQ_W];
      seq = request[`ATW_Q_SEQ];
      one_step_fu_seen++;
      if (!one_step_seq_two_step.exists(seq) || !one_step_seq_two_step[seq]) begin
        inst[0].error($sformatf("Follow_Up seq %0d for a one-step or unknown Sync", seq));
      end
    end
  end
endtask

// Announce oneStepReceiveCapable from the link partner of port 1
task automatic one_step_partner_signaling();
  atw_msg_t msg;
  real depart;
  bit good;
  msg = partner.new_msg(`ATW_MSG_SIGNALING);
  msg.sig_flags = 8'(1 << `ATW_MIR_ONE_STEP_RX);
  partner.send(msg, depart, good);
endtask

task automatic one_step_expect_checked(string phase, int minimum);
  $display("one_step_sync: %s, %0d one-step Syncs checked, %0d two-step Syncs, %0d Follow_Ups",
           phase, one_step_checked, one_step_two_step_syncs, one_step_fu_seen);
  if (one_step_checked < minimum) begin
    inst[0].error($sformatf("%s: only %0d one-step Sync requests checked", phase, one_step_checked));
  end
endtask

task automatic test_one_step_sync();
  logic [31:0] value;
  logic [31:0] fu_before;
  logic [31:0] fu_after;
  bit oper;
  start_watchdog(6_000_000);
  build_line(1, 100.0);
  gm.osc.set_freq_ppm(40.0);
  set_oscillator(inst[0].osc, 100.0, 0.0);
  power_up(1);
  configure(0);

  // Transmit one-step on port 1, receive one-step on port 0
  apb_write(0, SYNC_ONE_STEP_CFG, (32'd1 << ONE_STEP_PORT) | (32'd1 << 8));
  apb_expect(0, SYNC_ONE_STEP_CFG, (32'd1 << ONE_STEP_PORT) | (32'd1 << 8), "ONE_STEP_CFG");
  if (g_node[0].dut.one_step_rx_cfg !== NP'(1)) begin
    inst[0].error($sformatf("one_step_rx_cfg %b, expected port 0 only", g_node[0].dut.one_step_rx_cfg));
  end
  apb_expect(0, SYNC_ONE_STEP_OPER(0), 32'd0, "ONE_STEP_OPER before the neighbour's flag");

  // Two-step relay until the neighbour asks for one-step
  one_step_mode = ONE_STEP_RELAY;
  one_step_watch = 1;
  fork
    one_step_monitor();
  join_none
  gm.run();
  partner.run();
  wait_ns(40.0 * SYNC_NS);
  $display("one_step_sync: partner sends oneStepReceiveCapable");
  one_step_partner_signaling();
  oper = 0;
  for (int k = 0; k < 20 && !oper; k++) begin
    wait_ns(0.25 * SYNC_NS);
    apb_read(0, SYNC_ONE_STEP_OPER(0), value);
    oper = value[ONE_STEP_PORT];
  end
  if (!oper) inst[0].error("oneStepTxOper of port 1 not set after the partner's Signaling");
  if (one_step_two_step_syncs == 0) inst[0].error("no two-step Sync relayed before one-step started");

  // Two-step upstream
  wait_ns(30.0 * SYNC_NS);
  one_step_expect_checked("two-step upstream", 20);

  // One-step upstream
  $display("one_step_sync: grandmaster switches to one-step");
  gm.two_step = 0;
  one_step_checked = 0;
  wait_ns(30.0 * SYNC_NS);
  one_step_expect_checked("one-step upstream", 20);

  // This instance as grandmaster, one-step on port 1 only
  $display("one_step_sync: instance becomes grandmaster");
  gm.enabled = 0;
  wait_ns(2.0 * SYNC_NS);
  one_step_watch = 0;
  apb_read(0, SYNC_TX_FU(0), fu_before);
  apb_write(0, PORT_ROLE(0), (ROLE_DISABLED << 0) | (ROLE_MASTER << 2));
  apb_write(0, BMCA_CFG(0), 32'd1);
  one_step_mode = ONE_STEP_GM;
  one_step_checked = 0;
  one_step_seq_valid = 0;
  one_step_watch = 1;
  wait_ns(20.0 * SYNC_NS);
  one_step_watch = 0;
  one_step_expect_checked("grandmaster", 18);
  if (one_step_checked > 21) inst[0].error($sformatf("%0d grandmaster Syncs in 20 intervals", one_step_checked));
  apb_read(0, SYNC_TX_FU(0), fu_after);
  if (fu_after != fu_before) inst[0].error($sformatf("%0d Follow_Ups sent as one-step grandmaster", fu_after - fu_before));
  finish(1);
endtask
