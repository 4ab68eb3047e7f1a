// BMCA at the top level

atw_bmca_node_t bmca_node[MAX_HOPS];
atw_bmca_result_t bmca_expected[MAX_HOPS];
atw_gm bmca_tail_gm;

// Keep the control flag at module level, because Verilator gives a forked loop its own copy of an automatic variable
bit bmca_rogue_on;

localparam logic [15:0] BMCA_STEPS_LIMIT_REG = 'h1C;
localparam logic [15:0] BMCA_PRIORITY_REG = 'h04;
localparam logic [15:0] BMCA_SIG_INTERVAL_REG = 'h24;
localparam logic [15:0] BMCA_SIG_LOG_INTERVAL_REG = 'h28;
localparam logic [15:0] BMCA_GM_ID_LO_REG = 'h38;
localparam logic [15:0] BMCA_GM_ID_HI_REG = 'h3C;
localparam logic [15:0] BMCA_GM_STEPS_REG = 'h40;
localparam logic [15:0] BMCA_RX_ANNOUNCE_REG = 'h60;
localparam logic [15:0] BMCA_DISCARD_STEPS_REG = 'h64;
localparam logic [15:0] BMCA_DISCARD_OWN_REG = 'h68;
localparam logic [15:0] BMCA_DISCARD_LOOP_REG = 'h6C;
localparam logic [15:0] BMCA_ANN_TIMEOUT_REG = 'h70;
localparam logic [15:0] BMCA_RX_SIGNALING_REG = 'h78;
localparam logic [31:0] BMCA_CFG_SIG_ENABLE = 32'h2;
localparam logic [31:0] BMCA_CFG_AUTO = 32'h4;
localparam logic [31:0] BMCA_CFG_SIG_REQUIRED = 32'h8;

function automatic string bmca_roles_text(logic [31:0] word);
  string text;
  text = "";
  for (int p = 0; p < NP; p++) text = {text, " ", atw_bmca_role_name(int'(word[2*p+:2]))};
  return text;
endfunction

// Vector stored from an Announce of a model grandmaster
function automatic atw_bmca_vec_t bmca_model_vec(atw_gm node, int rx_port);
  atw_bmca_vec_t v;
  v.prio1 = node.prio1;
  v.quality = node.quality;
  v.prio2 = node.prio2;
  v.gm_id = node.clock_id;
  v.steps = node.steps_removed;
  v.src_id = node.port_id();
  v.rx_port = 16'(rx_port);
  return v;
endfunction

// Read the BMCA registers of domain 0 and compare them with the model
task automatic bmca_compare(int i, atw_bmca_result_t r, bit check_gm, bit report, output bit same);
  logic [31:0] roles;
  logic [31:0] info;
  logic [31:0] id_low;
  logic [31:0] id_high;
  logic [31:0] steps;
  logic [31:0] expected_roles;
  string why;

  apb_read(i, ROLE_STATUS(0), roles);
  apb_read(i, GM_INFO(0), info);
  apb_read(i, BMCA_REG(0, BMCA_GM_ID_LO_REG), id_low);
  apb_read(i, BMCA_REG(0, BMCA_GM_ID_HI_REG), id_high);
  apb_read(i, BMCA_REG(0, BMCA_GM_STEPS_REG), steps);
  expected_roles = atw_bmca_role_word(r, NP);
  why = "";
  if (roles !== expected_roles) begin
    why = $sformatf("ROLE_STATUS %h (%s), model %h (%s)", roles, bmca_roles_text(roles),
                    expected_roles, bmca_roles_text(expected_roles));
  end else if (check_gm && r.is_gm && info[0] !== 1'b0) begin
    why = $sformatf("GM_INFO %h is valid, model says this instance is grandmaster", info);
  end else if (check_gm && !r.is_gm) begin
    if (info[0] !== 1'b1 || info[3:1] !== 3'(r.slave_port) || info[15:8] !== r.best.prio1 ||
        info[23:16] !== r.best.prio2) begin
      why = $sformatf("GM_INFO %h, model valid port %0d priority1 %0d priority2 %0d", info,
                      r.slave_port, r.best.prio1, r.best.prio2);
    end else if ({id_high, id_low} !== r.best.gm_id) begin
      why = $sformatf("GM_ID %h, model %h", {id_high, id_low}, r.best.gm_id);
    end else if (steps[15:0] !== r.best.steps) begin
      why = $sformatf("GM_STEPS_REMOVED %0d, model %0d", steps[15:0], r.best.steps);
    end
  end
  same = (why == "");
  if (report) begin
    $display("bmca: inst%0d roles%s, GM_INFO %h, GM_ID %h, GM_STEPS_REMOVED %0d (model %s %h steps %0d)",
             i, bmca_roles_text(roles), info, {id_high, id_low}, steps[15:0],
             r.is_gm ? "grandmaster" : "slave of", r.best.gm_id, r.best.steps);
    if (!same) inst[i].error(why);
  end
endtask

// Poll every instance until all match the model or the limit passes
task automatic bmca_wait_match(int count, bit check_gm, real limit_ns, string what);
  real start;
  bit all_same;
  bit same;
  start = now_ns();
  do begin
    wait_ns(ANNOUNCE_NS / 8.0);
    all_same = 1;
    for (int i = 0; i < count; i++) begin
      bmca_compare(i, bmca_expected[i], check_gm, 0, same);
      if (!same) all_same = 0;
    end
  end while (!all_same && now_ns() - start < limit_ns);
  $display("bmca: %s, %s after %0.3f ms (limit %0.3f ms)", what,
           all_same ? "registers match the model" : "no match", (now_ns() - start) / 1.0e6,
           limit_ns / 1.0e6);
  for (int i = 0; i < count; i++) bmca_compare(i, bmca_expected[i], check_gm, 1, same);
endtask

// Settle the line by repeating the comparison until nothing moves
function automatic void bmca_line_model(int count, bit head_on, bit tail_on);
  atw_bmca_result_t r[MAX_HOPS];
  for (int round = 0; round < 2 * count + 4; round++) begin
    for (int i = 0; i < count; i++) r[i] = atw_bmca_auto(bmca_node[i]);
    for (int i = 0; i < count; i++) begin
      // Port 0 hears the head or the port 1 of the instance before
      bmca_node[i].stored_valid[0] = 0;
      if (i == 0) begin
        if (head_on) begin
          bmca_node[i].stored_valid[0] = 1;
          bmca_node[i].stored[0] = bmca_model_vec(gm, 0);
        end
      end else if (r[i-1].role[1] == ATW_BMCA_MASTER) begin
        bmca_node[i].stored_valid[0] = 1;
        bmca_node[i].stored[0] = atw_bmca_sent(bmca_node[i-1], r[i-1], 1);
        bmca_node[i].stored[0].rx_port = 16'd0;
      end

      // Port 1 hears the tail or the port 0 of the instance after
      bmca_node[i].stored_valid[1] = 0;
      if (i == count - 1) begin
        if (tail_on) begin
          bmca_node[i].stored_valid[1] = 1;
          bmca_node[i].stored[1] = bmca_model_vec(bmca_tail_gm, 1);
        end
      end else if (r[i+1].role[0] == ATW_BMCA_MASTER) begin
        bmca_node[i].stored_valid[1] = 1;
        bmca_node[i].stored[1] = atw_bmca_sent(bmca_node[i+1], r[i+1], 0);
        bmca_node[i].stored[1].rx_port = 16'd1;
      end
    end
  end
  for (int i = 0; i < count; i++) bmca_expected[i] = atw_bmca_auto(bmca_node[i]);
endfunction

// Automatic roles on ports 0 and 1, a long Sync timeout so that the roles follow Announces alone
task automatic bmca_auto_setup(int i);
  apb_write(i, SYNC_RECEIPT_TIMEOUT(0), 40 * ANNOUNCE_CYCLES);
  apb_write(i, PORT_ROLE(0), (ROLE_MASTER << 0) | (ROLE_MASTER << 2));
  apb_write(i, BMCA_CFG(0), BMCA_CFG_AUTO);
  bmca_node[i] = atw_bmca_node_default(inst[i].clock_id, NP);
  bmca_node[i].enabled[0] = 1;
  bmca_node[i].enabled[1] = 1;
  for (int p = 0; p < NP; p++) inst[i].master_port[p] = 0;
endtask

task automatic bmca_check_as_capable(int count);
  logic [31:0] status;
  for (int i = 0; i < count; i++) begin
    for (int p = 0; p < 2; p++) begin
      apb_read(i, PD_STATUS(p), status);
      if (!status[0]) inst[i].error($sformatf("port %0d not asCapable", p));
    end
  end
endtask

// ------------------------------------------------------------------
// Line of instances, a better grandmaster at the tail, then each leaves

task automatic test_bmca_line();
  logic [31:0] timeouts_before[MAX_HOPS];
  logic [31:0] timeouts_after[MAX_HOPS];
  real limit;
  start_watchdog(8_000_000);
  build_line(hops, 100.0);

  // Put a second grandmaster model at the tail in place of the partner
  bmca_tail_gm = new("gm_tail", 64'h00_1B_19_FF_FE_00_00_C0);
  bmca_tail_gm.tx_wire = link[hops].up;
  bmca_tail_gm.rx_wire = link[hops].down;
  bmca_tail_gm.link_mean_ns = 100.0;
  bmca_tail_gm.sync_interval_ns = SYNC_NS;
  bmca_tail_gm.announce_interval_ns = ANNOUNCE_NS;
  bmca_tail_gm.log_sync = 8'(LOG_SYNC);
  bmca_tail_gm.log_announce = 8'(LOG_ANNOUNCE);
  bmca_tail_gm.pdelay_interval_ns = PDELAY_NS;
  bmca_tail_gm.prio1 = 8'd50;
  bmca_tail_gm.enabled = 0;
  bmca_tail_gm.set_timescale(PTP_EPOCH_SEC + 48'd500, 0.0);
  partner = null;

  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  for (int i = 0; i < hops; i++) set_oscillator(inst[i].osc, 20.0, 0.0);
  power_up(hops);
  for (int i = 0; i < hops; i++) begin
    configure(i);
    bmca_auto_setup(i);
  end
  gm.run();
  bmca_tail_gm.run();
  wait_ns(2.0e6);
  bmca_check_as_capable(hops);
  limit = real'(hops + 6) * ANNOUNCE_NS;

  // Grandmaster at the head
  $display("bmca_line: %0d instances, grandmaster %h (priority1 %0d) at the head", hops, gm.clock_id, gm.prio1);
  bmca_line_model(hops, 1, 0);
  bmca_wait_match(hops, 1, limit, "head grandmaster");

  // Better grandmaster at the tail
  $display("bmca_line: grandmaster %h (priority1 %0d) starts at the tail", bmca_tail_gm.clock_id,
           bmca_tail_gm.prio1);
  bmca_tail_gm.enabled = 1;
  bmca_line_model(hops, 1, 1);
  bmca_wait_match(hops, 1, limit, "tail grandmaster");

  // Let the stale vectors time out before counting the next timeouts
  wait_ns(5.0 * ANNOUNCE_NS);
  for (int i = 0; i < hops; i++) apb_read(i, BMCA_REG(0, BMCA_ANN_TIMEOUT_REG), timeouts_before[i]);

  // Old grandmaster leaves, so only port 0 of the first instance times out
  $display("bmca_line: head grandmaster stops sending");
  gm.enabled = 0;
  bmca_line_model(hops, 0, 1);
  wait_ns(5.0 * ANNOUNCE_NS);
  bmca_wait_match(hops, 1, limit, "head grandmaster gone");
  for (int i = 0; i < hops; i++) begin
    int expected;
    apb_read(i, BMCA_REG(0, BMCA_ANN_TIMEOUT_REG), timeouts_after[i]);
    expected = (i == 0) ? 1 : 0;
    $display("bmca_line: inst%0d ANN_TIMEOUT moved by %0d, expected %0d", i,
             timeouts_after[i] - timeouts_before[i], expected);
    if (timeouts_after[i] - timeouts_before[i] != expected) begin
      inst[i].error($sformatf("ANN_TIMEOUT moved by %0d, expected %0d", timeouts_after[i] - timeouts_before[i],
                              expected));
    end
  end

  // Tail grandmaster leaves as well, so the best instance takes over
  $display("bmca_line: tail grandmaster stops sending");
  bmca_tail_gm.enabled = 0;
  bmca_line_model(hops, 0, 0);
  bmca_wait_match(hops, 1, real'(hops) * 5.0 * ANNOUNCE_NS + limit, "no external grandmaster");

  if (bmca_tail_gm.errors != 0) failures += bmca_tail_gm.errors;
  finish(hops);
endtask

// ------------------------------------------------------------------
// Rogue Announces on the master port

typedef struct {
  int  steps;
  int  loop_at;
  int  trace_len;
  bit  own_source;
  string what;
} bmca_rogue_case_t;

function automatic atw_msg_t bmca_rogue_msg(atw_gm node, bmca_rogue_case_t c, logic [63:0] own_id);
  atw_msg_t msg;
  node.announce_seq++;
  msg = node.new_msg(`ATW_MSG_ANNOUNCE);
  msg.seq = node.announce_seq;
  msg.log_int = node.log_announce;
  msg.flags[3] = 1'b1;
  msg.utc_offset = 16'd37;
  msg.prio1 = node.prio1;
  msg.quality = node.quality;
  msg.prio2 = node.prio2;
  msg.gm_id = node.clock_id;
  msg.steps = 16'(c.steps);
  msg.time_source = 8'h20;
  msg.trace_len = c.trace_len;
  msg.trace[0] = node.clock_id;
  for (int k = 1; k < c.trace_len; k++) msg.trace[k] = {32'h00_1B_19_FF, 16'hFE00, 16'h0E00 + 16'(k)};
  if (c.loop_at >= 0) msg.trace[c.loop_at] = own_id;
  if (c.own_source) msg.src_id = {own_id, 16'd2};
  return msg;
endfunction

task automatic test_bmca_rogue();
  localparam int STEPS_LIMIT = 8;
  atw_gm rogue;
  bmca_rogue_case_t cases[$];
  bmca_rogue_case_t qualified;
  logic [31:0] start_count[5];
  logic [31:0] end_count[5];
  int expected[5];
  logic [15:0] head_seq;
  bit same;
  start_watchdog(3_000_000);
  hops = 1;
  build_line(1, 100.0);
  set_oscillator(inst[0].osc, 20.0, 0.0);
  rogue = new("rogue", 64'h00_1B_19_FF_FE_00_00_D0);
  rogue.tx_wire = link[1].up;
  rogue.prio1 = 8'd10;
  rogue.log_announce = 8'(LOG_ANNOUNCE);
  power_up(1);
  configure(0);
  bmca_auto_setup(0);
  apb_write(0, BMCA_REG(0, BMCA_STEPS_LIMIT_REG), STEPS_LIMIT);
  gm.run();
  partner.run();
  wait_ns(2.0e6);
  bmca_check_as_capable(1);

  // Settle on the head grandmaster
  bmca_node[0].stored_valid[0] = 1;
  bmca_node[0].stored[0] = bmca_model_vec(gm, 0);
  bmca_expected[0] = atw_bmca_auto(bmca_node[0]);
  bmca_wait_match(1, 1, 6.0 * ANNOUNCE_NS, "head grandmaster");

  // Rogue cases, each better than the grandmaster in priority1
  cases.push_back('{STEPS_LIMIT, -1, 2, 0, "stepsRemoved at the limit"});
  cases.push_back('{255, -1, 2, 0, "stepsRemoved 255"});
  cases.push_back('{STEPS_LIMIT + 1, 1, 3, 0, "stepsRemoved above the limit and a loop"});
  cases.push_back('{1, 1, 3, 0, "own clockIdentity inside the pathTrace"});
  cases.push_back('{2, 4, 5, 0, "own clockIdentity last in the pathTrace"});
  cases.push_back('{0, 0, 1, 0, "own clockIdentity first in the pathTrace"});
  cases.push_back('{1, -1, 2, 1, "own sourcePortIdentity"});
  cases.push_back('{STEPS_LIMIT, 1, 3, 1, "own sourcePortIdentity, stepsRemoved and loop"});

  foreach (expected[c]) expected[c] = 0;
  for (int c = 0; c < 5; c++) apb_read(0, BMCA_REG(0, BMCA_RX_ANNOUNCE_REG + 16'(4 * c)), start_count[c]);
  head_seq = gm.announce_seq;
  for (int round = 0; round < 2; round++) begin
    foreach (cases[k]) begin
      atw_msg_t msg;
      atw_ann_verdict_e verdict;
      real depart;
      msg = bmca_rogue_msg(rogue, cases[k], inst[0].clock_id);
      verdict = atw_bmca_qualify(msg, inst[0].clock_id, 16'(STEPS_LIMIT));
      expected[0]++;
      case (verdict)
        ATW_ANN_STEPS: expected[1]++;
        ATW_ANN_OWN: expected[2]++;
        ATW_ANN_LOOP: expected[3]++;
        default: ;
      endcase
      $display("bmca_rogue: round %0d, %s, model verdict %s", round, cases[k].what, verdict.name());
      rogue.send_raw(rogue.frame_of(msg), 0, 0.0, depart);
      wait_ns(30000.0);
      bmca_compare(0, bmca_expected[0], 1, 0, same);
      if (!same) bmca_compare(0, bmca_expected[0], 1, 1, same);
    end
  end
  wait_ns(20000.0);

  // Discard counters exact, RX_ANNOUNCE within one head Announce at each end
  for (int c = 0; c < 5; c++) apb_read(0, BMCA_REG(0, BMCA_RX_ANNOUNCE_REG + 16'(4 * c)), end_count[c]);
  begin
    int head_sent;
    int rx;
    string names[4] = '{"RX_ANNOUNCE", "DISCARD_STEPS", "DISCARD_OWN", "DISCARD_LOOP"};
    head_sent = int'(16'(gm.announce_seq - head_seq));
    rx = end_count[0] - start_count[0];
    $display("bmca_rogue: RX_ANNOUNCE moved by %0d (%0d rogue, %0d from the head)", rx, expected[0], head_sent);
    if (rx < expected[0] + head_sent - 1 || rx > expected[0] + head_sent + 1) begin
      inst[0].error($sformatf("RX_ANNOUNCE moved by %0d, expected %0d +/- 1", rx, expected[0] + head_sent));
    end
    for (int c = 1; c < 4; c++) begin
      $display("bmca_rogue: %s moved by %0d, model %0d", names[c], end_count[c] - start_count[c], expected[c]);
      if (end_count[c] - start_count[c] != expected[c]) begin
        inst[0].error($sformatf("%s moved by %0d, model %0d", names[c], end_count[c] - start_count[c], expected[c]));
      end
    end
  end
  bmca_compare(0, bmca_expected[0], 1, 1, same);

  // Control: the same source with a qualified Announce takes over
  $display("bmca_rogue: control, qualified Announces from the same source");
  bmca_rogue_on = 1;
  qualified = '{1, -1, 2, 0, "qualified"};
  fork
    while (bmca_rogue_on) begin
      real depart;
      rogue.send_raw(rogue.frame_of(bmca_rogue_msg(rogue, qualified, inst[0].clock_id)), 0, 0.0, depart);
      wait_ns(ANNOUNCE_NS);
    end
  join_none
  bmca_node[0].stored_valid[1] = 1;
  bmca_node[0].stored[1] = atw_bmca_vec_of(bmca_rogue_msg(rogue, qualified, inst[0].clock_id), 1);
  bmca_expected[0] = atw_bmca_auto(bmca_node[0]);
  bmca_wait_match(1, 1, 4.0 * ANNOUNCE_NS, "qualified source on port 1");

  // Control ends and its vector times out
  bmca_rogue_on = 0;
  apb_read(0, BMCA_REG(0, BMCA_ANN_TIMEOUT_REG), start_count[4]);
  bmca_node[0].stored_valid[1] = 0;
  bmca_expected[0] = atw_bmca_auto(bmca_node[0]);
  wait_ns(4.0 * ANNOUNCE_NS);
  bmca_wait_match(1, 1, 4.0 * ANNOUNCE_NS, "qualified source gone");
  apb_read(0, BMCA_REG(0, BMCA_ANN_TIMEOUT_REG), end_count[4]);
  $display("bmca_rogue: ANN_TIMEOUT moved by %0d, expected 1", end_count[4] - start_count[4]);
  if (end_count[4] - start_count[4] != 1) inst[0].error($sformatf("ANN_TIMEOUT moved by %0d, expected 1", end_count[4] - start_count[4]));
  finish(1);
endtask

// ------------------------------------------------------------------
// External port configuration and gPTP-capable Signaling

task automatic bmca_wait_roles(int i, atw_bmca_result_t r, int limit_cycles, string what);
  logic [31:0] roles;
  logic [31:0] expected_roles;
  int waited;
  expected_roles = atw_bmca_role_word(r, NP);
  waited = 0;
  do begin
    wait_cycles(i, 50);
    waited += 50;
    apb_read(i, ROLE_STATUS(0), roles);
  end while (roles !== expected_roles && waited < limit_cycles);
  $display("bmca_external: inst%0d %s, ROLE_STATUS%s (model%s) after %0d cycles", i, what,
           bmca_roles_text(roles), bmca_roles_text(expected_roles), waited);
  if (roles !== expected_roles) begin
    inst[i].error($sformatf("%s: ROLE_STATUS %h, model %h", what, roles, expected_roles));
  end
endtask

task automatic test_bmca_external();
  localparam int SIG_CYCLES = 20000;
  localparam int SIG_TIMEOUT_CYCLES = 80000;
  int configured[ATW_BMCA_PORTS];
  bit capable[ATW_BMCA_PORTS];
  int table_roles[$][4];
  logic [31:0] word;
  logic [31:0] status;
  logic [31:0] count_before;
  logic [31:0] count_after;
  real enabled_at;
  real stop_at;
  real lost_at;
  real early;
  real late;
  real margin;
  atw_bmca_result_t r;
  start_watchdog(4_000_000);
  hops = 2;
  build_line(2, 100.0);
  power_up(2);
  for (int i = 0; i < 2; i++) begin
    configure(i);
    for (int p = 0; p < NP; p++) inst[i].master_port[p] = 0;
    bmca_node[i] = atw_bmca_node_default(inst[i].clock_id, NP);
    bmca_node[i].enabled[0] = 1;
    bmca_node[i].enabled[1] = 1;
  end
  gm.run();
  partner.run();
  wait_ns(2.0e6);
  bmca_check_as_capable(2);
  foreach (capable[p]) capable[p] = 1;

  // Each desired state in turn on inst1, ports 2 and 3 with their links down
  table_roles.push_back('{ROLE_SLAVE, ROLE_MASTER, ROLE_MASTER, ROLE_SLAVE});
  table_roles.push_back('{ROLE_MASTER, ROLE_SLAVE, ROLE_DISABLED, ROLE_DISABLED});
  table_roles.push_back('{ROLE_SLAVE, ROLE_SLAVE, ROLE_DISABLED, ROLE_DISABLED});
  table_roles.push_back('{ROLE_PASSIVE, ROLE_MASTER, ROLE_DISABLED, ROLE_DISABLED});
  table_roles.push_back('{ROLE_DISABLED, ROLE_SLAVE, ROLE_DISABLED, ROLE_DISABLED});
  table_roles.push_back('{ROLE_MASTER, ROLE_MASTER, ROLE_DISABLED, ROLE_DISABLED});
  table_roles.push_back('{ROLE_PASSIVE, ROLE_PASSIVE, ROLE_DISABLED, ROLE_DISABLED});
  table_roles.push_back('{ROLE_SLAVE, ROLE_PASSIVE, ROLE_DISABLED, ROLE_DISABLED});
  foreach (table_roles[k]) begin
    foreach (configured[p]) configured[p] = (p < 4) ? table_roles[k][p] : ROLE_DISABLED;
    word = 0;
    for (int p = 0; p < NP && p < 4; p++) word[2*p+:2] = 2'(configured[p]);
    apb_write(1, PORT_ROLE(0), word);
    r = atw_bmca_external(bmca_node[1], configured, 0, capable);
    bmca_wait_roles(1, r, 2000, $sformatf("PORT_ROLE %h", word));
  end

  // Signaling on both, a gPTP-capable neighbour required on inst1
  foreach (configured[p]) configured[p] = ROLE_DISABLED;
  configured[0] = ROLE_SLAVE;
  configured[1] = ROLE_MASTER;
  apb_write(1, PORT_ROLE(0), (ROLE_SLAVE << 0) | (ROLE_MASTER << 2));
  for (int i = 0; i < 2; i++) begin
    apb_write(i, BMCA_REG(0, BMCA_SIG_INTERVAL_REG), SIG_CYCLES);
    apb_write(i, BMCA_REG(0, BMCA_SIG_LOG_INTERVAL_REG), 32'(8'(-2)));
  end
  apb_write(1, SIG_RECEIPT_TIMEOUT(0), SIG_TIMEOUT_CYCLES);
  apb_read(1, BMCA_REG(0, BMCA_RX_SIGNALING_REG), count_before);
  apb_write(0, BMCA_CFG(0), BMCA_CFG_SIG_ENABLE);
  enabled_at = now_ns();
  apb_write(1, BMCA_CFG(0), BMCA_CFG_SIG_ENABLE | BMCA_CFG_SIG_REQUIRED);
  $display("bmca_external: Signaling every %0d cycles, inst1 gPTP-capable timeout %0d cycles", SIG_CYCLES,
           SIG_TIMEOUT_CYCLES);
  wait_ns(5.0 * real'(SIG_CYCLES) * 12.5);

  // Only inst0 sends Signaling to inst1
  foreach (capable[p]) capable[p] = 0;
  capable[0] = 1;
  apb_read(1, NBR_STATUS(0), status);
  $display("bmca_external: inst1 NBR_STATUS %h", status);
  if (status[1:0] !== 2'b01) inst[1].error($sformatf("NBR_STATUS %h, expected port 0 gPTP-capable only", status));
  r = atw_bmca_external(bmca_node[1], configured, 1, capable);
  bmca_wait_roles(1, r, 2000, "SIG_REQUIRED, neighbour on port 0 only");

  // Neighbour stops, capability must drop one timeout after its last Signaling
  apb_write(0, BMCA_CFG(0), 0);
  stop_at = now_ns();
  apb_read(1, BMCA_REG(0, BMCA_RX_SIGNALING_REG), count_after);
  begin
    int sent_min;
    int sent_max;
    int received;
    received = count_after - count_before;
    sent_min = 2 * int'($floor((stop_at - enabled_at) / (real'(SIG_CYCLES) * 12.5))) - 2;
    sent_max = 2 * int'($ceil((stop_at - enabled_at) / (real'(SIG_CYCLES) * 12.5))) + 2;
    $display("bmca_external: inst1 RX_SIGNALING moved by %0d while inst0 sent (expected %0d to %0d)", received,
             sent_min, sent_max);
    if (received < sent_min || received > sent_max) inst[1].error($sformatf("RX_SIGNALING moved by %0d", received));
  end
  lost_at = -1.0;
  margin = 0.001 * real'(SIG_TIMEOUT_CYCLES) * 12.5 + 5000.0;
  early = stop_at + real'(SIG_TIMEOUT_CYCLES - SIG_CYCLES) * 12.5 - margin;
  late = stop_at + real'(SIG_TIMEOUT_CYCLES) * 12.5 + margin;
  while (lost_at < 0.0 && now_ns() < late + 20000.0) begin
    wait_cycles(1, 100);
    apb_read(1, NBR_STATUS(0), status);
    if (!status[0]) lost_at = now_ns();
  end
  $display("bmca_external: gPTP-capable lost %0.1f us after the neighbour stopped (window %0.1f to %0.1f us)",
           (lost_at - stop_at) / 1000.0, (early - stop_at) / 1000.0, (late - stop_at) / 1000.0);
  if (lost_at < 0.0 || lost_at < early || lost_at > late) begin
    inst[1].error($sformatf("gPTP-capable of port 0 lost at %0.1f us, outside the window", (lost_at - stop_at) / 1000.0));
  end
  if (status[8] !== 1'b0) inst[1].error($sformatf("NBR_STATUS %h keeps oneStepReceiveCapable after the timeout", status));
  capable[0] = 0;
  r = atw_bmca_external(bmca_node[1], configured, 1, capable);
  bmca_wait_roles(1, r, 2000, "SIG_REQUIRED, no gPTP-capable neighbour");

  // Neighbour restarts
  apb_write(0, BMCA_CFG(0), BMCA_CFG_SIG_ENABLE);
  wait_ns(2.0 * real'(SIG_CYCLES) * 12.5 + 10000.0);
  apb_read(1, NBR_STATUS(0), status);
  $display("bmca_external: inst1 NBR_STATUS %h after the neighbour restarted", status);
  if (status[1:0] !== 2'b01) inst[1].error($sformatf("NBR_STATUS %h, expected port 0 gPTP-capable again", status));
  capable[0] = 1;
  r = atw_bmca_external(bmca_node[1], configured, 1, capable);
  bmca_wait_roles(1, r, 2000, "SIG_REQUIRED, neighbour back");
  finish(2);
endtask
