// Sync engine unit testbench

`timescale 1ns / 1ps
`include "atw_defs.vh"

module tb_sync;
  import atw_ref_pkg::*;

  localparam int NP = 4;
  localparam int ND = 2;
  localparam int QW = `ATW_TXREQ_W;
  localparam int DW = `ATW_DS_W;
  localparam int RW = `ATW_REC_W;
  localparam int INTERVAL = 3000;
  localparam int UPSTREAM_EVERY = 2500;
  localparam int ROUNDS = 60;
  localparam int WATCHDOG = 400_000;
  localparam int DEADLINE_TIMEOUT = 1000;
  localparam int DEADLINE_LEAD = 40;
  localparam int DEADLINE_ATTEMPTS = 40;
  localparam logic [79:0] UPSTREAM_ID = 80'h00_1B_19_FF_FE_00_00_A0_0001;
  localparam atw_ivl_t TOLERANCE = 1;

  // Ports and domains of the scenario
  localparam int SLAVE_PORT = 0;
  localparam int RELAY_TWO_STEP = 1;
  localparam int RELAY_ONE_STEP = 2;
  localparam int GM_ONE_STEP = 3;
  localparam int GM_DOMAIN = 1;

  logic clk = 0;
  logic rst_n = 0;
  logic [ND-1:0] dom_rst = '0;
  bit deadline_phase = 0;
  bit noise_on = 1;
  int deadline_timeouts = 0;
  logic [31:0] last_accept_now = '0;
  logic [ND*`ATW_EPOCH_W-1:0] dom_epoch = '0;
  longint cycle = 0;
  int errors = 0;

  always #6.25 clk = ~clk;

  // Design signals
  logic                               reg_valid;
  logic                               reg_write;
  logic [`ATW_REG_ADDR_W-1:0]         reg_addr;
  logic [`ATW_REG_DATA_W-1:0]         reg_wdata;
  logic [`ATW_REG_DATA_W-1:0]         reg_rdata;
  logic                               reg_hit;
  logic [NP-1:0]                      desc_valid;
  logic [NP-1:0]                      desc_req;
  logic [NP-1:0]                      desc_grant;
  logic [NP-1:0]                      desc_word_valid;
  logic [NP*`ATW_DESC_WORD_W-1:0]     desc_word_data;
  logic [NP-1:0]                      desc_word_last;
  logic [NP-1:0]                      desc_word_drop;
  logic [NP-1:0]                      rec_valid;
  logic [NP*RW-1:0]                   rec_data;
  logic [NP-1:0]                      rec_ready;
  logic [NP-1:0]                      sync_valid;
  logic [NP*QW-1:0]                   sync_data;
  logic [NP-1:0]                      sync_ready;
  logic [NP-1:0]                      fu_valid;
  logic [NP*QW-1:0]                   fu_data;
  logic [NP-1:0]                      fu_ready;
  logic                               body_valid;
  logic [`ATW_PORT_W-1:0]             body_port;
  logic [`ATW_BWR_W-1:0]              body_data;
  logic                               body_ready;
  logic [NP*`ATW_IVL_W-1:0]           link_delay;
  logic [NP*`ATW_RATE_W-1:0]          nrr;
  logic [ND*NP*`ATW_ROLE_W-1:0]       role;
  logic [ND-1:0]                      is_gm;
  logic [NP-1:0]                      one_step_rx_cfg;
  logic [ND*`ATW_RATE_W-1:0]          dom_rate_ratio;
  logic                               mul_req_valid;
  logic                               mul_req_ready;
  logic [`ATW_MUL_A_W-1:0]            mul_req_a;
  logic [`ATW_MUL_B_W-1:0]            mul_req_b;
  logic [`ATW_ARITH_TAG_W-1:0]        mul_req_tag;
  logic                               mul_rsp_valid;
  logic [`ATW_MUL_P_W-1:0]            mul_rsp_product;
  logic [`ATW_ARITH_TAG_W-1:0]        mul_rsp_tag;
  logic                               smp_valid;
  logic [`ATW_SMP_W-1:0]              smp_data;
  logic [ND-1:0]                      sync_loss;
  logic [`ATW_IRQ_W-1:0]              irq_event;

  atw_sync #(
      .NUM_PORTS  (NP),
      .NUM_DOMAINS(ND)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_rst         ('0),
      .port_epoch       ('0),
      .dom_rst          (dom_rst),
      .dom_epoch        (dom_epoch),
      .reg_valid        (reg_valid),
      .reg_write        (reg_write),
      .reg_addr         (reg_addr),
      .reg_wdata        (reg_wdata),
      .reg_rdata        (reg_rdata),
      .reg_hit          (reg_hit),
      .cfg_dom_number   ('0),
      .cfg_dom_major_sdo({ND{4'h1}}),
      .cfg_dom_minor_sdo('0),
      .dom_step_epoch   ('0),
      .desc_valid       (desc_valid),
      .desc_req         (desc_req),
      .desc_grant       (desc_grant),
      .desc_word_valid  (desc_word_valid),
      .desc_word_data   (desc_word_data),
      .desc_word_last   (desc_word_last),
      .desc_word_drop   (desc_word_drop),
      .rec_valid        (rec_valid),
      .rec_data         (rec_data),
      .rec_ready        (rec_ready),
      .sync_valid       (sync_valid),
      .sync_data        (sync_data),
      .sync_ready       (sync_ready),
      .fu_valid         (fu_valid),
      .fu_data          (fu_data),
      .fu_ready         (fu_ready),
      .body_valid       (body_valid),
      .body_port        (body_port),
      .body_data        (body_data),
      .body_ready       (body_ready),
      .link_delay       (link_delay),
      .nrr              (nrr),
      .as_capable       ('1),
      .role             (role),
      .is_gm            (is_gm),
      .one_step_rx_cfg  (one_step_rx_cfg),
      .nbr_one_step_rx  ('1),
      .dom_rate_ratio   (dom_rate_ratio),
      .mul_req_valid    (mul_req_valid),
      .mul_req_ready    (mul_req_ready),
      .mul_req_a        (mul_req_a),
      .mul_req_b        (mul_req_b),
      .mul_req_tag      (mul_req_tag),
      .mul_rsp_valid    (mul_rsp_valid),
      .mul_rsp_product  (mul_rsp_product),
      .mul_rsp_tag      (mul_rsp_tag),
      .smp_valid        (smp_valid),
      .smp_data         (smp_data),
      .smp_ready        (1'b1),
      .sync_loss        (sync_loss),
      .irq_event        (irq_event)
  );

  // Upstream Syncs the engine has been given, by preciseOriginTimestamp
  typedef struct {
    atw_fine_t t_in;
    atw_fine_t t_dom;
    atw_ivl_t corr;
    int csro;
  } upstream_t;

  upstream_t upstream[atw_fine_t];
  logic [RW-1:0] rec_queue[NP][$];
  longint rec_due[NP][$];
  atw_fine_t egress_local[ND][NP][logic [15:0]];
  bit sync_two_step[ND][NP][logic [15:0]];
  logic [`ATW_MUL_P_W+`ATW_ARITH_TAG_W-1:0] mul_pipe[$];
  longint mul_due[$];
  atw_ivl_t mean_delay;
  int nrr_eps;
  int relayed_fu;
  int relayed_one_step;
  int gm_fu;
  int gm_one_step;
  int samples;
  int noise_sent;
  int stale_sent;
  int stale_dropped;

  function automatic void error(string text);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  function automatic atw_fine_t local_at(longint k);
    return (atw_fine_t'(1_700_000_000) * ATW_FINE_PER_SEC) + atw_fine_t'(k) * (ATW_FINE_PER_NS * 25 / 2);
  endfunction

  function automatic logic [`ATW_TS_W-1:0] ts_of(atw_fine_t fine);
    return atw_ts_pack(atw_fine_to_ts(fine));
  endfunction

  function automatic logic [DW-1:0] descriptor(logic [3:0] msg_type, int dom, logic [15:0] seq,
                                                bit two_step, atw_ivl_t corr, atw_fine_t t_in,
                                                atw_fine_t t_dom, logic [`ATW_BODY_W-1:0] body,
                                                logic [79:0] src, int port);
    logic [DW-1:0] word;
    logic [15:0] flags;
    word = '0;
    flags = '0;
    flags[`ATW_FLAG_TWO_STEP] = two_step;
    word[`ATW_DS_TYPE] = msg_type;
    word[`ATW_DS_DOM] = 2'(dom);
    word[`ATW_DS_DOM_EPOCH] = dom_epoch[dom*`ATW_EPOCH_W+:`ATW_EPOCH_W];
    word[`ATW_DS_SEQ] = seq;
    word[`ATW_DS_FLAGS] = flags;
    word[`ATW_DS_CORR] = corr;
    word[`ATW_DS_SRC_ID] = src;
    word[`ATW_DS_TS_LOCAL] = ts_of(t_in);
    word[`ATW_DS_TS_DOM] = ts_of(t_dom);
    word[`ATW_DS_ORIGIN] = body[`ATW_B_ORIGIN];
    word[`ATW_DS_CSRO] = body[`ATW_B_CSRO];
    word[`ATW_DS_GM_TBI] = body[`ATW_B_GM_TBI];
    word[`ATW_DS_GM_PHASE] = body[`ATW_B_GM_PHASE];
    word[`ATW_DS_GM_FREQ] = body[`ATW_B_GM_FREQ];
    return word;
  endfunction

  // Register bus of one access, at most one every seven cycles as atw_regs issues them
  task automatic reg_write_word(logic [15:0] addr, logic [31:0] data);
    @(posedge clk);
    reg_valid <= 1;
    reg_write <= 1;
    reg_addr <= addr;
    reg_wdata <= data;
    @(posedge clk);
    reg_valid <= 0;
    reg_write <= 0;
    repeat (5) @(posedge clk);
  endtask

  // A read is answered in one of the three cycles after it, a counter in the third
  task automatic reg_read_word(logic [15:0] addr, output logic [31:0] data);
    logic hit;
    @(posedge clk);
    reg_valid <= 1;
    reg_write <= 0;
    reg_addr <= addr;
    @(posedge clk);
    reg_valid <= 0;
    data = '0;
    hit = 0;
    repeat (3) begin
      @(posedge clk);
      data = data | reg_rdata;
      hit = hit | reg_hit;
    end
    repeat (2) @(posedge clk);
    if (!hit) error($sformatf("register %h not decoded", addr));
  endtask

  function automatic logic [15:0] sync_reg(int d, int offset);
    return `ATW_WIN_SYNC + 16'(16'h80 * d) + 16'(offset);
  endfunction

  // Descriptor store of every port, the other engines hold the read port a quarter of the time
  atw_desc_bfm #(
      .NP    (NP),
      .DESC_W(DW),
      .WORDS (`ATW_DS_WORDS)
  ) u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_valid     (desc_valid),
      .desc_req       (desc_req),
      .desc_grant     (desc_grant),
      .desc_word_valid(desc_word_valid),
      .desc_word_data (desc_word_data),
      .desc_word_last (desc_word_last),
      .desc_word_drop (desc_word_drop)
  );

  // Queues towards the design, multiplier and TX ports
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int p = 0; p < NP; p++) begin
      if (rec_valid[p] && rec_ready[p]) begin
        void'(rec_queue[p].pop_front());
        void'(rec_due[p].pop_front());
      end
    end
    if (mul_req_valid && mul_req_ready) begin
      logic signed [`ATW_MUL_P_W-1:0] product;
      product = $signed(mul_req_a) * $signed(mul_req_b);
      mul_pipe.push_back({product, mul_req_tag});
      mul_due.push_back(cycle + 4);
    end
    mul_rsp_valid <= 0;
    if (mul_due.size() > 0 && mul_due[0] == cycle + 1) begin
      {mul_rsp_product, mul_rsp_tag} <= mul_pipe.pop_front();
      void'(mul_due.pop_front());
      mul_rsp_valid <= 1;
    end
    mul_req_ready <= ($urandom_range(3) != 0);
    sync_ready <= NP'($urandom);
    fu_ready <= NP'($urandom);
    body_ready <= 1'($urandom);
  end

  always @(*) begin
    for (int p = 0; p < NP; p++) begin
      rec_valid[p] = rec_queue[p].size() > 0 && rec_due[p][0] <= cycle;
      rec_data[p*RW+:RW] = (rec_queue[p].size() > 0) ? rec_queue[p][0] : '0;
    end
  end

  // Check the TX requests the ports take
  // Correction and body posted with each request, taken from the engine's body writer
  logic [`ATW_BODY_W-1:0] posted_body[NP][2];
  atw_ivl_t posted_corr[NP][2];

  always @(posedge clk) begin
    if (rst_n && dut.u_tx.u_stage.load && !dut.u_tx.u_stage.busy) begin
      posted_body[dut.u_tx.u_stage.load_port][dut.u_tx.u_stage.load_line == `ATW_TXQ_FOLLOW_UP] =
          dut.u_tx.u_stage.load_body;
      posted_corr[dut.u_tx.u_stage.load_port][dut.u_tx.u_stage.load_line == `ATW_TXQ_FOLLOW_UP] =
          dut.u_tx.u_stage.load_corr;
    end
    for (int p = 0; p < NP; p++) begin
      if (rst_n && sync_valid[p] && sync_ready[p]) take_sync(p, sync_data[p*QW+:QW]);
      if (rst_n && fu_valid[p] && fu_ready[p]) take_fu(p, fu_data[p*QW+:QW]);
    end
    if (rst_n && smp_valid) check_sample(smp_data);
    if (rst_n && dut.u_slave.cmd_accept && dut.u_slave.cmd_dom == 0) last_accept_now = dut.u_slave.now_reg;
    if (rst_n && deadline_phase && dut.u_slave.cmd_rx_timeout && dut.u_slave.cmd_dom == 0) begin
      deadline_timeouts++;
      if (dut.u_slave.now_reg - last_accept_now < DEADLINE_TIMEOUT) begin
        error($sformatf("receipt timeout %0d cycles after the last accepted Sync", dut.u_slave.now_reg - last_accept_now));
      end
    end
  end

  function automatic void take_sync(int p, logic [QW-1:0] request);
    int d;
    logic [15:0] seq;
    logic [15:0] flags;
    logic [`ATW_BODY_W-1:0] body;
    d = int'(request[`ATW_Q_DOM]);
    seq = request[`ATW_Q_SEQ];
    flags = request[`ATW_Q_FLAGS];
    body = request[`ATW_Q_HAS_BODY] ? posted_body[p][0] : '0;
    sync_two_step[d][p][seq] = flags[`ATW_FLAG_TWO_STEP];
    if (request[`ATW_Q_ONE_STEP] == flags[`ATW_FLAG_TWO_STEP]) error($sformatf("port %0d Sync with ONE_STEP equal to twoStepFlag", p));
    if (d == 0 && p == RELAY_ONE_STEP) begin
      check_one_step_relay(request, body, posted_corr[p][0]);
    end else if (d == GM_DOMAIN && p == GM_ONE_STEP) begin
      if (!request[`ATW_Q_ONE_STEP] || !request[`ATW_Q_ORIGIN_NOW] || !request[`ATW_Q_HAS_BODY]
          || request[`ATW_Q_REF] != 0 || request[`ATW_Q_RATE] != 0 || body != 0
          || posted_corr[p][0] != 0) begin
        error("grandmaster one-step Sync fields");
      end
      gm_one_step++;
    end else if ((d == 0 && p == RELAY_TWO_STEP) || (d == GM_DOMAIN && p == RELAY_TWO_STEP)) begin
      logic [RW-1:0] record;
      atw_fine_t egress;
      if (request[`ATW_Q_ONE_STEP]) error($sformatf("port %0d domain %0d Sync is one-step", p, d));

      // Answer with the egress record some cycles later
      egress = local_at(cycle + 40);
      egress_local[d][p][seq] = egress;
      record = '0;
      record[`ATW_R_HANDLE] = request[`ATW_Q_HANDLE];
      record[`ATW_R_SEQ] = seq;
      record[`ATW_R_TS_LOCAL] = ts_of(egress);
      record[`ATW_R_TS_DOM] = ts_of(egress + (atw_fine_t'(d + 1) * 777 * ATW_FINE_PER_NS) + 12345);
      rec_queue[p].push_back(record);
      rec_due[p].push_back(cycle + 40);
    end else begin
      error($sformatf("Sync on port %0d of domain %0d, which is not a master port", p, d));
    end
  endfunction

  function automatic void check_one_step_relay(logic [QW-1:0] request, logic [`ATW_BODY_W-1:0] body,
                                              atw_ivl_t corr);
    atw_fine_t origin;
    upstream_t up;
    int rr;
    atw_fine_t ref_model;
    atw_fine_t ref_time;
    atw_fine_t depart;
    atw_ivl_t edited;
    atw_ivl_t two_step;
    origin = atw_wts_to_fine(body[`ATW_B_ORIGIN]);
    if (!request[`ATW_Q_ONE_STEP] || request[`ATW_Q_ORIGIN_NOW] || !request[`ATW_Q_HAS_BODY]) error("relay one-step Sync flags");
    if (!upstream.exists(origin)) begin
      error("one-step Sync with an unknown origin");
      return;
    end
    up = upstream[origin];
    rr = atw_rate_ratio(up.csro, nrr_eps);
    ref_model = atw_upstream_tx_time(up.t_in, mean_delay, nrr_eps);
    ref_time = atw_ts_to_fine(atw_ts_unpack(request[`ATW_Q_REF]));
    if (corr != up.corr) error("one-step Sync CORR");
    if (int'(request[`ATW_Q_RATE]) != rr || int'(body[`ATW_B_CSRO]) != rr) error("one-step Sync RATE or CSRO");
    if (ref_time - ref_model > atw_ivl_to_fine(TOLERANCE) || ref_model - ref_time > atw_ivl_to_fine(TOLERANCE)) begin
      error($sformatf("one-step Sync REF off by %0d (2^-32 ns)", ref_time - ref_model));
    end

    // The editor's correction equals the two-step relay correction
    depart = up.t_in + atw_ivl_to_fine(atw_ivl_t'($urandom_range(20000, 1000)) <<< 16);
    edited = corr + atw_rate_apply(atw_ivl_between(depart, ref_time), rr);
    two_step = atw_relay_corr_spec(up.corr, rr, nrr_eps, mean_delay, depart, up.t_in);
    if (edited - two_step > TOLERANCE || two_step - edited > TOLERANCE) begin
      error($sformatf("one-step edit gives %0d, two-step relay %0d", edited, two_step));
    end
    relayed_one_step++;
  endfunction

  function automatic void take_fu(int p, logic [QW-1:0] request);
    int d;
    logic [15:0] seq;
    logic [`ATW_BODY_W-1:0] body;
    atw_ivl_t corr;
    d = int'(request[`ATW_Q_DOM]);
    seq = request[`ATW_Q_SEQ];
    body = posted_body[p][1];
    corr = posted_corr[p][1];
    if (!request[`ATW_Q_HAS_BODY]) error($sformatf("port %0d Follow_Up without a body", p));
    if (!sync_two_step[d][p].exists(seq) || !sync_two_step[d][p][seq]) begin
      error($sformatf("port %0d Follow_Up seq %0d without a two-step Sync", p, seq));
      return;
    end
    if (d == GM_DOMAIN) begin
      atw_ts_t dom_ts;
      dom_ts = atw_fine_to_ts(egress_local[d][p][seq] + (atw_fine_t'(d + 1) * 777 * ATW_FINE_PER_NS) + 12345);
      if (body[`ATW_B_ORIGIN] != {dom_ts.sec, 2'b00, dom_ts.ns} || corr != {48'd0, dom_ts.frac}) begin
        error("grandmaster Follow_Up origin or correction");
      end
      gm_fu++;
    end else begin
      atw_fine_t origin;
      upstream_t up;
      int rr;
      atw_ivl_t model;
      origin = atw_wts_to_fine(body[`ATW_B_ORIGIN]);
      if (!upstream.exists(origin)) begin
        error("relayed Follow_Up with an unknown origin");
        return;
      end
      up = upstream[origin];
      rr = atw_rate_ratio(up.csro, nrr_eps);
      model = atw_relay_corr_spec(up.corr, rr, nrr_eps, mean_delay, egress_local[d][p][seq], up.t_in);
      if (corr - model > TOLERANCE || model - corr > TOLERANCE) begin
        error($sformatf("relayed correction %0d, model %0d", corr, model));
      end
      if (int'(body[`ATW_B_CSRO]) != rr) error("relayed cumulativeScaledRateOffset");
      relayed_fu++;
    end
  endfunction

  function automatic void check_sample(logic [`ATW_SMP_W-1:0] sample);
    upstream_t up;
    atw_offset_t model;
    atw_offset_t got;
    bit found;
    got = atw_offset_unpack(sample[`ATW_S_OFFSET]);
    found = 0;
    foreach (upstream[origin]) begin
      up = upstream[origin];
      model = atw_offset_sample(up.t_dom, origin, up.corr, mean_delay, up.csro);
      if (model == got) found = 1;
    end
    if (!found) error($sformatf("offset sample %h matches no upstream Sync", got));
    samples++;
  endfunction

  // One upstream Sync on the slave port, two-step with its Follow_Up or one-step
  task automatic upstream_sync(logic [15:0] seq, bit two_step);
    atw_fine_t t_in;
    atw_fine_t t_dom;
    atw_fine_t origin_fine;
    logic [`ATW_WTS_W-1:0] origin;
    atw_ivl_t sync_corr;
    atw_ivl_t fu_corr;
    int csro;
    logic [`ATW_BODY_W-1:0] body;
    upstream_t up;
    t_in = local_at(cycle);
    t_dom = t_in + atw_fine_t'($urandom_range(5000, 0)) * ATW_FINE_PER_NS;
    origin_fine = t_in - atw_fine_t'($urandom_range(3000, 100)) * ATW_FINE_PER_NS;
    origin = atw_fine_to_wts(origin_fine);
    sync_corr = two_step ? atw_ivl_t'($urandom_range(400000, 0)) : atw_ivl_t'(0);
    fu_corr = atw_ivl_t'($urandom_range(90_000_000, 0));
    csro = int'($urandom_range(400_000_000, 0)) - 200_000_000;
    body = '0;
    body[`ATW_B_ORIGIN] = origin;
    body[`ATW_B_CSRO] = csro;
    body[`ATW_B_GM_PHASE] = 96'h1234_5678_9ABC;
    up.t_in = t_in;
    up.t_dom = t_dom;
    up.corr = two_step ? sync_corr + fu_corr : fu_corr;
    up.csro = csro;
    upstream[atw_wts_to_fine(origin)] = up;
    if (two_step) begin
      u_desc.push(SLAVE_PORT, descriptor(`ATW_MSG_SYNC, 0, seq, 1, sync_corr, t_in, t_dom, '0,
                                                  UPSTREAM_ID, SLAVE_PORT));
      repeat (300) @(posedge clk);
      u_desc.push(SLAVE_PORT, descriptor(`ATW_MSG_FOLLOW_UP, 0, seq, 0, fu_corr, 0, 0, body,
                                                  UPSTREAM_ID, SLAVE_PORT));
    end else begin
      u_desc.push(SLAVE_PORT, descriptor(`ATW_MSG_SYNC, 0, seq, 0, fu_corr, t_in, t_dom, body,
                                                  UPSTREAM_ID, SLAVE_PORT));
    end
  endtask

  // Syncs from other ports keep the descriptor class busy, in domain 0 and
  // the grandmaster domain by turns so that the engine switches slave records
  task automatic noise();
    forever begin
      @(posedge clk);
      for (int p = 1; p < NP; p++) begin
        if (noise_on && u_desc.size(p) < 4) begin
          u_desc.push(p, descriptor(`ATW_MSG_SYNC, (noise_sent % 2) * GM_DOMAIN, 16'(noise_sent), 1, 0,
                                    local_at(cycle), local_at(cycle), '0, 80'h55, p));
          noise_sent++;
        end
      end
    end
  endtask

  // Send a one-step Sync on the slave port that is read with a stale port epoch
  task automatic stale_sync(logic [15:0] seq);
    atw_fine_t t_in;
    atw_fine_t origin_fine;
    logic [`ATW_BODY_W-1:0] body;
    t_in = local_at(cycle);
    do begin
      origin_fine = t_in - atw_fine_t'($urandom_range(90000, 10000)) * ATW_FINE_PER_NS;
    end while (upstream.exists(atw_wts_to_fine(atw_fine_to_wts(origin_fine))));
    body = '0;
    body[`ATW_B_ORIGIN] = atw_fine_to_wts(origin_fine);
    body[`ATW_B_CSRO] = 32'($urandom);
    @(negedge clk);
    while (u_desc.size(SLAVE_PORT) != 0) @(negedge clk);
    u_desc.drop_next_read(SLAVE_PORT);
    u_desc.push(SLAVE_PORT, descriptor(`ATW_MSG_SYNC, 0, seq, 0, atw_ivl_t'($urandom), t_in, t_in, body,
                                       UPSTREAM_ID, SLAVE_PORT));
    stale_sent++;
  endtask

  // Count the descriptors the store marks stale
  always @(posedge clk) begin
    if (rst_n && desc_word_valid[SLAVE_PORT] && desc_word_last[SLAVE_PORT] && desc_word_drop[SLAVE_PORT]) begin
      stale_dropped++;
    end
  end

  initial begin
    logic [31:0] value;
    reg_valid = 0;
    reg_write = 0;
    reg_addr = 0;
    reg_wdata = 0;
    mul_req_ready = 0;
    mul_rsp_valid = 0;
    mul_rsp_product = 0;
    mul_rsp_tag = 0;
    sync_ready = 0;
    fu_ready = 0;
    body_ready = 0;
    is_gm = 0;
    mean_delay = (atw_ivl_t'($urandom_range(600, 300)) <<< 16) + atw_ivl_t'($urandom_range(65535));
    nrr_eps = int'($urandom_range(400_000_000, 0)) - 200_000_000;
    link_delay = '0;
    nrr = '0;
    link_delay[SLAVE_PORT*`ATW_IVL_W+:`ATW_IVL_W] = mean_delay;
    nrr[SLAVE_PORT*`ATW_RATE_W+:`ATW_RATE_W] = nrr_eps;
    role = '0;
    role[(0*NP+SLAVE_PORT)*2+:2] = `ATW_ROLE_SLAVE;
    role[(0*NP+RELAY_TWO_STEP)*2+:2] = `ATW_ROLE_MASTER;
    role[(0*NP+RELAY_ONE_STEP)*2+:2] = `ATW_ROLE_MASTER;
    role[(GM_DOMAIN*NP+RELAY_TWO_STEP)*2+:2] = `ATW_ROLE_MASTER;
    role[(GM_DOMAIN*NP+GM_ONE_STEP)*2+:2] = `ATW_ROLE_MASTER;
    $display("tb_sync: meanLinkDelay %0d, neighborRateRatio epsilon %0d", mean_delay, nrr_eps);

    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (5) @(posedge clk);

    // Intervals, one-step transmit on ports 2 and 3, one-step receive on port 0
    for (int d = 0; d < ND; d++) begin
      reg_write_word(sync_reg(d, 'h04), INTERVAL);
      reg_write_word(sync_reg(d, 'h0C), 4 * UPSTREAM_EVERY);
    end
    reg_write_word(`ATW_WIN_SYNC + 16'h200, 32'h0000_010C);
    reg_read_word(`ATW_WIN_SYNC + 16'h200, value);
    if (value != 32'h0000_010C) error($sformatf("ONE_STEP_CFG reads %h", value));
    if (one_step_rx_cfg != 4'b0001) error($sformatf("one_step_rx_cfg %b", one_step_rx_cfg));
    reg_read_word(sync_reg(0, 'h4C), value);
    if (value != 32'h0000_000C) error($sformatf("ONE_STEP_OPER(0) reads %h", value));

    // Relay and grandmaster at once, with a descriptor flood from the other ports
    $display("tb_sync: %0d upstream Syncs, two-step then one-step, domain 1 grandmaster", ROUNDS);
    is_gm = 2'b10;
    fork
      noise();
    join_none
    for (int k = 0; k < ROUNDS; k++) begin
      fork
        upstream_sync(16'(100 + k), k < ROUNDS / 2);
      join_none
      if (k >= ROUNDS / 2 && k % 3 == 0) begin
        repeat (UPSTREAM_EVERY / 2) @(posedge clk);
        stale_sync(16'(200 + k));
        repeat (UPSTREAM_EVERY / 2 - 1) @(posedge clk);
      end else begin
        repeat (UPSTREAM_EVERY) @(posedge clk);
      end
      if (k % 10 == 9) begin
        $display("tb_sync: round %0d, relayed Follow_Ups %0d, one-step relays %0d, grandmaster %0d/%0d, samples %0d",
                 k + 1, relayed_fu, relayed_one_step, gm_fu, gm_one_step, samples);
      end
    end
    repeat (2000) @(posedge clk);

    reg_read_word(sync_reg(0, 'h40), value);
    if (value != dom_rate_ratio[31:0]) error("RATE_RATIO differs from dom_rate_ratio");
    reg_read_word(sync_reg(0, 'h2C), value);
    if (value != 0) error($sformatf("REC_MISMATCH %0d", value));
    $display("tb_sync: relayed Follow_Ups %0d, one-step relays %0d, grandmaster Follow_Ups %0d, one-step %0d, samples %0d, noise %0d",
             relayed_fu, relayed_one_step, gm_fu, gm_one_step, samples, noise_sent);
    if (relayed_fu < ROUNDS / 2 - 2) error("too few relayed Follow_Ups");
    if (relayed_one_step < ROUNDS - 2) error("too few one-step relays");
    if (gm_fu < ROUNDS * UPSTREAM_EVERY / INTERVAL - 2 || gm_one_step < ROUNDS * UPSTREAM_EVERY / INTERVAL - 2) begin
      error("too few grandmaster Syncs");
    end
    if (samples < ROUNDS - 2) error("too few samples");
    $display("tb_sync: %0d stale Syncs sent, %0d read as stale", stale_sent, stale_dropped);
    if (stale_sent == 0 || stale_dropped != stale_sent) error("stale Syncs not all read as stale");

    // Sequence rules: a repeated sequenceId is stale, a Follow_Up of another sequenceId matches nothing
    begin
      logic [31:0] stale_before;
      logic [31:0] stale_after;
      logic [31:0] no_match_before;
      logic [31:0] no_match_after;
      logic [15:0] seq;
      seq = 16'(100 + ROUNDS);
      $display("tb_sync: sequence rules, Sync %0d twice, then Sync %0d with the Follow_Up of %0d", seq, seq + 1,
               seq + 2);
      upstream_sync(seq, 1);
      repeat (2000) @(posedge clk);
      reg_read_word(sync_reg(0, 'h18), stale_before);
      u_desc.push(SLAVE_PORT, descriptor(`ATW_MSG_SYNC, 0, seq, 1, 0, local_at(cycle), local_at(cycle), '0,
                                         UPSTREAM_ID, SLAVE_PORT));
      repeat (300) @(posedge clk);
      reg_read_word(sync_reg(0, 'h18), stale_after);
      if (stale_after - stale_before != 1) begin
        error($sformatf("repeated Sync %0d moved DISCARD_STALE by %0d, expected 1", seq, stale_after - stale_before));
      end
      reg_read_word(sync_reg(0, 'h1C), no_match_before);
      u_desc.push(SLAVE_PORT, descriptor(`ATW_MSG_SYNC, 0, seq + 16'd1, 1, 0, local_at(cycle), local_at(cycle), '0,
                                         UPSTREAM_ID, SLAVE_PORT));
      repeat (300) @(posedge clk);
      u_desc.push(SLAVE_PORT, descriptor(`ATW_MSG_FOLLOW_UP, 0, seq + 16'd2, 0, 0, 0, 0, '0, UPSTREAM_ID,
                                         SLAVE_PORT));
      repeat (300) @(posedge clk);
      reg_read_word(sync_reg(0, 'h1C), no_match_after);
      if (no_match_after - no_match_before != 1) begin
        error($sformatf("Follow_Up %0d after Sync %0d moved FU_NO_MATCH by %0d, expected 1", seq + 2, seq + 1,
                        no_match_after - no_match_before));
      end

      // Drop a Sync of another port epoch
      begin
        logic [DW-1:0] stale;
        logic [31:0] last;
        stale = descriptor(`ATW_MSG_SYNC, 0, seq + 16'd3, 1, 0, local_at(cycle), local_at(cycle), '0, UPSTREAM_ID,
                           SLAVE_PORT);
        stale[`ATW_DS_PORT_EPOCH] = 1;
        u_desc.push(SLAVE_PORT, stale);
        repeat (300) @(posedge clk);
        reg_read_word(sync_reg(0, 'h48), last);
        if (last[16:0] != {1'b1, seq + 16'd1}) begin
          error($sformatf("LAST_SEQ %h after a Sync %0d of another port epoch, expected valid %0d", last, seq + 3,
                          seq + 1));
        end
      end

      // Reset domain 0 in the cycle after a one-step Sync is accepted, while
      // its slave record is still being written back and its pair runs. The
      // noise stops first, so that the next Sync finds the reset record in
      // the working register.
      noise_on = 0;
      for (int p = 1; p < NP; p++) begin
        while (u_desc.size(p) != 0) @(negedge clk);
      end
      repeat (300) @(posedge clk);
      begin
        logic [31:0] last;
        int samples_before;
        int waited;
        $display("tb_sync: domain 0 reset inside the pair job of one-step Sync %0d", seq + 4);
        samples_before = samples;
        upstream_sync(seq + 16'd4, 0);
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
        end while (!dut.u_store.accept && waited < 2000);
        if (waited >= 2000) error("one-step Sync was not accepted");
        @(posedge clk);
        dom_rst[0] <= 1'b1;
        @(posedge clk);
        dom_rst[0] <= 1'b0;
        dom_epoch[0+:`ATW_EPOCH_W] <= dom_epoch[0+:`ATW_EPOCH_W] + 1'b1;
        repeat (500) @(posedge clk);
        if (samples != samples_before) error("the pair cut by the domain reset sent a sample");
        if (dut.u_store.slave_valid_reg[0]) error("slave record of domain 0 valid after the reset in its job");
        reg_read_word(sync_reg(0, 'h48), last);
        if (last[16]) error($sformatf("LAST_SEQ %h valid after the domain reset", last));

        // The same sequenceId is accepted again and its pair completes
        upstream_sync(seq + 16'd4, 0);
        repeat (500) @(posedge clk);
        if (samples != samples_before + 1) error("no sample from the Sync after the domain reset");
        reg_read_word(sync_reg(0, 'h48), last);
        if (last[16:0] != {1'b1, seq + 16'd4}) begin
          error($sformatf("LAST_SEQ %h after the domain reset, expected valid %0d", last, seq + 4));
        end
        if (!dut.u_store.slave_valid_reg[0]) error("slave record of domain 0 not valid after its next Sync");
      end

      // Syncs taken in the cycles around the receipt deadline of the one
      // before, some while their own job loads the slave record. A timeout
      // may fire only when the last accepted Sync is a whole timeout old.
      begin
        logic [31:0] timeouts_before;
        logic [31:0] timeouts_after;
        logic [31:0] deadline;
        logic [31:0] start_now;
        logic [15:0] next_seq;
        int hits;
        int waited;
        int lead;
        lead = DEADLINE_LEAD;
        $display("tb_sync: Syncs at the receipt deadline, RECEIPT_TIMEOUT %0d cycles", DEADLINE_TIMEOUT);
        reg_write_word(sync_reg(0, 'h0C), DEADLINE_TIMEOUT);
        reg_read_word(sync_reg(0, 'h20), timeouts_before);
        hits = 0;
        next_seq = seq + 16'd10;
        upstream_sync(next_seq, 0);
        for (int attempt = 0; attempt < DEADLINE_ATTEMPTS; attempt++) begin
          waited = 0;
          while (!dut.u_store.accept && waited < 2000) begin
            @(negedge clk);
            waited++;
          end
          if (waited >= 2000) error("a Sync at the receipt deadline was not accepted");
          deadline = dut.u_slave.now_reg + DEADLINE_TIMEOUT;
          deadline_phase = 1;
          @(negedge clk);

          // Push the next Sync so that its load starts just before the deadline
          while (dut.u_slave.now_reg + 32'(lead) < deadline) @(negedge clk);
          next_seq++;
          upstream_sync(next_seq, 0);
          start_now = '1;
          waited = 0;
          while (!dut.u_store.accept && waited < 2000) begin
            if (dut.u_store.start && dut.u_store.start_slave) start_now = dut.u_slave.now_reg;
            @(negedge clk);
            waited++;
          end
          if (start_now <= deadline && deadline <= dut.u_slave.now_reg) hits++;
          if (start_now != '1) lead = lead + int'(start_now - deadline) + 2;
          if (lead < 1 || lead > DEADLINE_TIMEOUT / 2) lead = DEADLINE_LEAD;
        end
        repeat (300) @(posedge clk);
        deadline_phase = 0;
        reg_read_word(sync_reg(0, 'h20), timeouts_after);
        $display("tb_sync: %0d of %0d Syncs loaded their record across the deadline, %0d timeouts fired", hits,
                 DEADLINE_ATTEMPTS, deadline_timeouts);
        if (timeouts_after - timeouts_before != 32'(deadline_timeouts)) begin
          error($sformatf("RECEIPT_TIMEOUT moved by %0d for %0d timeouts", timeouts_after - timeouts_before,
                          deadline_timeouts));
        end
        if (hits == 0) error("no Sync loaded its record across the receipt deadline");
        reg_write_word(sync_reg(0, 'h0C), 4 * UPSTREAM_EVERY);
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
