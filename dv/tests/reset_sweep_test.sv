// Resets landed in every engine state

// Sync interval of the sweep, 2^-15 s, with the servo gains and the
// proportional hold scaled to it, so that a relock takes few cycles
localparam int RSW_LOG_SYNC = -15;
localparam int RSW_SYNC_CYCLES = 2441;
localparam real RSW_SYNC_NS = 1.0e9 / 32768.0;
localparam int RSW_GAIN = 4;

// Cycles scanned after a trigger, scans without a new state before a group
// ends, and the bound of a relock in Sync intervals (servo_acquire allows 300)
localparam int RSW_SCAN = 600;
localparam int RSW_IDLE_SCANS = 3;
localparam int RSW_LOCK_SYNCS = 100;

// Cycles a counter may lag its frame, and the RX configuration of the counters
localparam int RSW_LAG = 300;

// Machines whose reset landings atw_cover.sv counts
localparam int RSW_PD_CALC = 0;
localparam int RSW_SYNC_SEQ = 1;
localparam int RSW_SERVO = 2;
localparam int RSW_IO = 3;
localparam int RSW_ARITH = 4;
localparam int RSW_RELAY = 5;
localparam int RSW_FRONT = 6;
localparam int RSW_DOM = 7;
localparam int RSW_BUILD = 8;
localparam int RSW_MACHINES = 9;

int rsw_states[RSW_MACHINES] = '{20, 15, 12, 11, 4, 4, 4, 4, 3};
string rsw_machine_names[RSW_MACHINES] = '{"pdelay_calc", "sync_seq", "servo", "io", "arith", "sync_relay",
                                           "eng_front", "servo_dom", "tx_build"};
logic [31:0] rsw_landed[RSW_MACHINES];
bit rsw_ran[RSW_MACHINES];
int rsw_rounds;
int rsw_core_resets;
int rsw_port_resets;
int rsw_dom_resets;
int rsw_first_checked;
int rsw_relay_rounds;
int rsw_relocks;
int rsw_relock_max;
int rsw_balances;
int rsw_io_rounds;
int rsw_io_starts;

// Counters balanced against the testbench's frame records
typedef enum int {
  RSW_COUNT_RX,
  RSW_COUNT_RX_TYPE,
  RSW_COUNT_TX_TYPE
} rsw_count_e;

typedef struct {
  logic [15:0] addr;
  string name;
  rsw_count_e kind;
  int port;
  int index;
} rsw_counter_t;

rsw_counter_t rsw_counters[$];

// Cover points of one engine front end that a reset now would hit
function automatic logic [31:0] rsw_front_mask(bit fetch, bit granted, bit item_valid);
  logic [31:0] mask;
  mask = 0;
  if (!fetch && !item_valid) mask[0] = 1'b1;
  if (fetch && !granted) mask[1] = 1'b1;
  if (fetch && granted) mask[2] = 1'b1;
  if (item_valid) mask[3] = 1'b1;
  return mask;
endfunction

// Sample every machine of instance 0 as its cover module does: the states
// that a reset at the next rising edge lands in, and whether that reset is on
function automatic void rsw_sample(output logic [31:0] mask[RSW_MACHINES], output bit active[RSW_MACHINES]);
  mask[RSW_PD_CALC] = 32'd1 << g_node[0].dut.u_pdelay.u_calc.state_reg;
  active[RSW_PD_CALC] = !g_node[0].dut.u_pdelay.u_calc.rst_n;
  mask[RSW_SYNC_SEQ] = 32'd1 << g_node[0].dut.u_sync.u_seq.state_reg;
  active[RSW_SYNC_SEQ] = !g_node[0].dut.u_sync.u_seq.rst_n;
  mask[RSW_SERVO] = 32'd1 << g_node[0].dut.u_servo.eng_state_reg;
  active[RSW_SERVO] = !g_node[0].dut.u_servo.rst_n;
  mask[RSW_IO] = 32'd1 << g_node[0].dut.u_io.eng_state_reg;
  active[RSW_IO] = !g_node[0].dut.u_io.rst_n;
  mask[RSW_ARITH] = 32'd1 << g_node[0].dut.u_arith.div_state_reg;
  active[RSW_ARITH] = !g_node[0].dut.u_arith.rst_n;
  mask[RSW_RELAY] = 0;
  for (int k = 0; k < ND * NP; k++) mask[RSW_RELAY] |= 32'd1 << g_node[0].dut.u_sync.u_relay.dp_state_reg[k];
  active[RSW_RELAY] = !g_node[0].dut.u_sync.u_relay.rst_n;
  mask[RSW_FRONT] = rsw_front_mask(g_node[0].dut.u_pdelay.u_front.fetch_reg, g_node[0].dut.u_pdelay.u_front.granted_reg,
                                   g_node[0].dut.u_pdelay.u_front.item_valid_reg) |
                    rsw_front_mask(g_node[0].dut.u_sync.u_front.fetch_reg, g_node[0].dut.u_sync.u_front.granted_reg,
                                   g_node[0].dut.u_sync.u_front.item_valid_reg);
  active[RSW_FRONT] = !g_node[0].dut.u_pdelay.u_front.rst_n;
  mask[RSW_DOM] = 32'd1 << g_node[0].dut.u_servo.g_dom[0].u_dom.state_reg;
  active[RSW_DOM] = !g_node[0].dut.u_servo.g_dom[0].u_dom.rst_n || g_node[0].dut.u_servo.g_dom[0].u_dom.dom_rst;

  // Builders of the two linked ports, each with its own port reset
  mask[RSW_BUILD] = 0;
  active[RSW_BUILD] = 0;
  if (!g_node[0].dut.g_port[0].u_port.u_tx.u_build.rst_n || g_node[0].dut.g_port[0].u_port.u_tx.u_build.port_rst) begin
    mask[RSW_BUILD] |= 32'd1 << g_node[0].dut.g_port[0].u_port.u_tx.u_build.state_reg;
    active[RSW_BUILD] = 1;
  end
  if (!g_node[0].dut.g_port[1].u_port.u_tx.u_build.rst_n || g_node[0].dut.g_port[1].u_port.u_tx.u_build.port_rst) begin
    mask[RSW_BUILD] |= 32'd1 << g_node[0].dut.g_port[1].u_port.u_tx.u_build.state_reg;
    active[RSW_BUILD] = 1;
  end
endfunction

// State of the builder of port p
function automatic int rsw_build_state(int p);
  return (p == 0) ? int'(g_node[0].dut.g_port[0].u_port.u_tx.u_build.state_reg) :
                    int'(g_node[0].dut.g_port[1].u_port.u_tx.u_build.state_reg);
endfunction

// Mirror the cover modules in every cycle, after the test has driven the
// inputs of the next rising edge
task automatic rsw_monitor();
  logic [31:0] mask[RSW_MACHINES];
  bit active[RSW_MACHINES];
  forever begin
    @(negedge clk[0]);
    #2;
    rsw_sample(mask, active);
    for (int m = 0; m < RSW_MACHINES; m++) begin
      if (active[m] && rsw_ran[m] && (mask[m] & ~rsw_landed[m]) != 0) begin
        $display("reset_sweep: cycle %0d, reset lands in %s state mask %h", inst[0].cycle + 1, rsw_machine_names[m],
                 mask[m] & ~rsw_landed[m]);
        rsw_landed[m] |= mask[m];
      end
      if (!active[m]) rsw_ran[m] = 1;
    end
  end
endtask

// True when a core reset at the next rising edge lands in a state not landed yet
function automatic bit rsw_new_state();
  logic [31:0] mask[RSW_MACHINES];
  bit active[RSW_MACHINES];
  rsw_sample(mask, active);
  for (int m = 0; m < RSW_MACHINES; m++) begin
    if (m == RSW_BUILD) begin
      // Take the builders of ports 0 and 1 as a core reset sees them
      if (((32'd1 << rsw_build_state(0)) | (32'd1 << rsw_build_state(1))) & ~rsw_landed[m]) return 1;
    end else if ((mask[m] & ~rsw_landed[m]) != 0) begin
      return 1;
    end
  end
  return 0;
endfunction


// Count of states of the machines in the list not landed yet
function automatic int rsw_missing(int machines[$]);
  int missing;
  missing = 0;
  foreach (machines[k]) begin
    for (int s = 0; s < rsw_states[machines[k]]; s++) if (!rsw_landed[machines[k]][s]) missing++;
  end
  return missing;
endfunction

function automatic void rsw_report_landings();
  int landed;
  int total;
  landed = 0;
  total = 0;
  for (int m = 0; m < RSW_MACHINES; m++) begin
    string missing;
    int count;
    missing = "";
    count = 0;
    for (int s = 0; s < rsw_states[m]; s++) begin
      total++;
      if (rsw_landed[m][s]) begin
        landed++;
        count++;
      end else begin
        missing = {missing, $sformatf(" %0d", s)};
      end
    end
    $display("reset_sweep: %s landed in %0d of %0d states%s%s", rsw_machine_names[m], count, rsw_states[m],
             (missing == "") ? "" : ", not in", missing);
  end
  $display("reset_sweep: %0d of %0d reset landings", landed, total);
endfunction

// ------------------------------------------------------------------
// Configuration and traffic

// The peer delay settings of records_reset, the sweep's Sync interval with
// scaled servo gains, and CLOCK_ID last so nothing leaves before it
task automatic rsw_configure();
  apb_write(0, PD_INTERVAL, RREC_PD_INTERVAL);
  apb_write(0, PD_LOG_INTERVAL, 32'(8'(LOG_PDELAY)));
  apb_write(0, PD_TIMEOUT, RREC_PD_TIMEOUT);
  apb_write(0, PD_SELECT, 32'(RREC_WINDOW) << 8);
  for (int p = 0; p < 2; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)});
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  apb_write(0, SYNC_INTERVAL(0), RSW_SYNC_CYCLES);
  apb_write(0, SYNC_LOG_INTERVAL(0), 32'(8'(RSW_LOG_SYNC)));
  apb_write(0, SYNC_RECEIPT_TIMEOUT(0), 3 * RSW_SYNC_CYCLES);
  apb_write(0, ANN_INTERVAL(0), ANNOUNCE_CYCLES);
  apb_write(0, ANN_LOG_INTERVAL(0), 32'(8'(LOG_ANNOUNCE)));
  apb_write(0, ANN_RECEIPT_TIMEOUT(0), 3 * ANNOUNCE_CYCLES);
  apb_write(0, PORT_ROLE(0), (ROLE_SLAVE << 0) | (ROLE_MASTER << 2));
  apb_write(0, SERVO_REG(0, 'h04), 32'h30000 * RSW_GAIN);
  apb_write(0, SERVO_REG(0, 'h08), 32'h8000 * RSW_GAIN);
  apb_write(0, SERVO('h100), 12000 / RSW_GAIN);
  apb_write(0, DOM_CFG(0), dom_cfg_value(1, 0));
  apb_write(0, CLOCK_ID_LO, inst[0].clock_id[31:0]);
  apb_write(0, CLOCK_ID_HI, inst[0].clock_id[63:32]);
  inst[0].clock_id_written = 1;
endtask

// Grandmaster and link partner on 40 ns cables, the sweep's Sync interval
task automatic rsw_line();
  build_line(1, 40.0);
  gm.sync_interval_ns = RSW_SYNC_NS;
  gm.log_sync = 8'(RSW_LOG_SYNC);
  gm.osc.set_freq_ppm(30.0);
  partner.osc.set_freq_ppm(-40.0);
  set_oscillator(inst[0].osc, 50.0, 0.0);
  gm.pdelay_interval_ns = 60_000.0;
  partner.pdelay_interval_ns = 60_000.0;
  rrec_cable_ns[0] = 40.0;
  rrec_cable_ns[1] = 40.0;

  // The neighbours check the responder against the cable, which a core
  // reset changes while their exchanges are open
  gm.pd_tolerance_ns = 1000.0;
  partner.pd_tolerance_ns = 1000.0;
  inst[0].keep_records = 1;
  inst[0].steps_allowed[0] = 1_000_000;
  for (int p = 0; p < 2; p++) inst[0].pd_model[p].select_window = RREC_WINDOW;
endtask

// ------------------------------------------------------------------
// Recovery checks

// Poll the servo of domain 0 every two Sync intervals until it is locked
task automatic rsw_wait_lock(string what);
  logic [31:0] status;
  int waited;
  waited = 0;
  apb_read(0, SERVO_STATUS(0), status);
  while (status[1:0] != `ATW_SERVO_LOCKED && waited < RSW_LOCK_SYNCS) begin
    wait_cycles(0, 2 * RSW_SYNC_CYCLES);
    waited += 2;
    apb_read(0, SERVO_STATUS(0), status);
  end
  if (status[1:0] != `ATW_SERVO_LOCKED) begin
    inst[0].error($sformatf("%s: servo STATUS %h, not locked %0d Sync intervals after the reset", what, status,
                            waited));
    return;
  end
  rsw_relocks++;
  if (waited > rsw_relock_max) rsw_relock_max = waited;
  $display("reset_sweep: %s, servo locked again within %0d Sync intervals", what, waited);
endtask

function automatic void rsw_add(logic [15:0] addr, string name, rsw_count_e kind, int port, int index);
  rsw_counter_t c;
  c.addr = addr;
  c.name = name;
  c.kind = kind;
  c.port = port;
  c.index = index;
  rsw_counters.push_back(c);
endfunction

// The RX counters of ports 0 and 1, their peer delay message counters and
// the Sync and Follow_Up counters of domain 0
function automatic void rsw_list();
  rsw_counters.delete();
  for (int p = 0; p < 2; p++) begin
    for (int c = 0; c < ATW_RX_COUNTERS; c++) rsw_add(PORT_RX(p, 4 * c), $sformatf("PORT(%0d).%s", p, atw_rx_counter_name(c)), RSW_COUNT_RX, p, c);
    rsw_add(PD_PORT(p, 'h10), $sformatf("PD(%0d).TX_REQ", p), RSW_COUNT_TX_TYPE, p, `ATW_MSG_PDELAY_REQ);
    rsw_add(PD_PORT(p, 'h24), $sformatf("PD(%0d).RX_REQ", p), RSW_COUNT_RX_TYPE, p, `ATW_MSG_PDELAY_REQ);
    rsw_add(PD_PORT(p, 'h28), $sformatf("PD(%0d).TX_RESP", p), RSW_COUNT_TX_TYPE, p, `ATW_MSG_PDELAY_RESP);
  end
  rsw_add(SYNC_RX_SYNC(0), "SYNC(0).RX_SYNC", RSW_COUNT_RX_TYPE, 0, `ATW_MSG_SYNC);
  rsw_add(SYNC_RX_FU(0), "SYNC(0).RX_FU", RSW_COUNT_RX_TYPE, 0, `ATW_MSG_FOLLOW_UP);
  rsw_add(SYNC_TX_SYNC(0), "SYNC(0).TX_SYNC", RSW_COUNT_TX_TYPE, 1, `ATW_MSG_SYNC);
  rsw_add(SYNC_TX_FU(0), "SYNC(0).TX_FU", RSW_COUNT_TX_TYPE, 1, `ATW_MSG_FOLLOW_UP);
endfunction

// Increments of one counter that the frame records give between two cycles:
// received frames by their eof cycle, sent frames by their sof cycle
function automatic int rsw_count(rsw_counter_t c, longint from, longint to);
  int count;
  int deltas[ATW_RX_COUNTERS];
  atw_rx_cfg_t cfg;
  cfg = atw_rx_cfg_default();
  cfg.enable[0] = 1;
  cfg.domain_num[0] = 0;
  count = 0;
  if (c.kind == RSW_COUNT_TX_TYPE) begin
    foreach (inst[0].tx_records[c.port][k]) begin
      atw_phy_record r;
      r = inst[0].tx_records[c.port][k];
      if (r.sof_cycle < from || r.sof_cycle > to || r.err) continue;
      if (inst[0].frame_type(r.data) == c.index) count++;
    end
    return count;
  end
  foreach (inst[0].rx_records[c.port][k]) begin
    atw_phy_record r;
    r = inst[0].rx_records[c.port][k];
    if (r.eof_cycle < from || r.eof_cycle > to) continue;
    if (c.kind == RSW_COUNT_RX) begin
      atw_rx_deltas(inst[0].frame_reason(r.data, r.err, cfg), deltas);
      count += deltas[c.index];
    end else if (!r.err && inst[0].frame_reason(r.data, 0, cfg) == ATW_RX_OK &&
                 inst[0].frame_type(r.data) == c.index) begin
      count++;
    end
  end
  return count;
endfunction

// Read every listed counter, with the cycles each read was queued and done
task automatic rsw_read_counters(output logic [31:0] values[$], output longint queued[$], output longint done[$]);
  values.delete();
  queued.delete();
  done.delete();
  foreach (rsw_counters[k]) begin
    logic [31:0] value;
    queued.push_back(inst[0].cycle);
    apb_read(0, rsw_counters[k].addr, value);
    values.push_back(value);
    done.push_back(inst[0].cycle);
  end
endtask

// Compare the increments between two readings with the frames in between:
// every frame well inside the span must count, and none outside it
task automatic rsw_balance(string what, logic [31:0] first[$], longint first_queued[$], longint first_done[$]);
  logic [31:0] last[$];
  longint last_queued[$];
  longint last_done[$];
  int bad;
  rsw_read_counters(last, last_queued, last_done);
  wait_cycles(0, 2 * RSW_LAG);
  bad = 0;
  foreach (rsw_counters[k]) begin
    int lower;
    int upper;
    int delta;
    if (rsw_counters[k].kind == RSW_COUNT_TX_TYPE) begin
      lower = rsw_count(rsw_counters[k], first_done[k] + RSW_LAG, last_queued[k] - RSW_LAG);
      upper = rsw_count(rsw_counters[k], first_queued[k] - RSW_LAG, last_done[k] + RSW_LAG);
    end else begin
      lower = rsw_count(rsw_counters[k], first_done[k], last_queued[k] - RSW_LAG);
      upper = rsw_count(rsw_counters[k], first_queued[k] - RSW_LAG, last_done[k]);
    end
    delta = int'(last[k] - first[k]);
    if (delta < lower || delta > upper || $isunknown(last[k])) begin
      bad++;
      inst[0].error($sformatf("%s: %s moved by %0d after the reset, the frame records give %0d to %0d", what,
                              rsw_counters[k].name, delta, lower, upper));
    end
  end
  rsw_balances++;
  $display("reset_sweep: %s, %0d counters balanced against the frame records, %0d outside", what,
           rsw_counters.size(), bad);
endtask

// After a core reset: the configuration again, the first two published
// exchanges of both ports, the first relayed Follow_Up, the relock, and the
// counters over the relock
task automatic rsw_recover_core(string what, int relay_checked, int relay_failed);
  logic [31:0] first[$];
  longint first_queued[$];
  longint first_done[$];
  int checked_before;
  rsw_configure();
  checked_before = rrec_first_checked;
  for (int p = 0; p < 2; p++) begin
    automatic int port = p;
    rrec_checks_open++;
    fork
      begin
        rrec_check_first(port, what);
        rrec_checks_open--;
      end
    join_none
  end
  while (rrec_checks_open > 0) wait_cycles(0, 16);
  rsw_first_checked += rrec_first_checked - checked_before;
  checked_before = rrec_relay_rounds;
  rrec_check_relay(what, relay_checked, relay_failed);
  rsw_relay_rounds += rrec_relay_rounds - checked_before;
  rsw_read_counters(first, first_queued, first_done);
  rsw_wait_lock(what);
  rsw_balance(what, first, first_queued, first_done);
endtask

// Core reset of two cycles from the next rising edge
task automatic rsw_core_reset();
  for (int p = 0; p < 2; p++) begin
    foreach (inst[0].mac_expect[p][k]) inst[0].mac_expect[p][k].may_cut = 1;
    if (inst[0].mac_active[p] != null) inst[0].mac_active[p].may_cut = 1;
  end
  inst[0].set_reset(0);
  rel_after_tick();
  inst[0].release_request = 1;
  rel_after_tick();
  rsw_core_resets++;
endtask

// Wait for a frame of msg_type on port p, then scan the cycles after its eof
// and reset the core in the first one that lands in a new state. Gives
// whether it reset.
task automatic rsw_core_round(string group, int msg_type, int p, output bit fired);
  longint eof_cycle;
  atw_msg_t msg;
  bit found;
  int relay_checked;
  int relay_failed;
  string what;
  fired = 0;
  rel_trim_records(64);
  rel_wait_rx(p, msg_type, 8 * RSW_SYNC_CYCLES, eof_cycle, msg, found);
  if (!found) begin
    inst[0].error($sformatf("%s: no frame of messageType %0d on port %0d", group, msg_type, p));
    return;
  end
  while (inst[0].cycle <= eof_cycle + RSW_SCAN) begin
    if (rsw_new_state()) begin
      rsw_rounds++;
      what = $sformatf("%s round %0d, core reset %0d cycles after the eof of messageType %0d on port %0d", group,
                       rsw_rounds, inst[0].cycle - eof_cycle, msg_type, p);
      $display("reset_sweep: %s", what);
      relay_checked = inst[0].relay_checked;
      relay_failed = inst[0].relay_failed;
      rsw_core_reset();

      // Switch both cables between 40 and 400 ns, so a result kept from
      // before the reset is far from the model's
      rrec_swap_cable(-1);
      rsw_recover_core(what, relay_checked, relay_failed);
      fired = 1;
      return;
    end
    rel_after_tick();
  end
endtask

// Core resets after frames of the given types until the listed machines have
// landed in every state or a few scans in a row find nothing new
task automatic rsw_core_group(string group, int types[$], int ports[$], int machines[$], int max_rounds);
  int idle;
  int turn;
  int rounds;
  idle = 0;
  turn = 0;
  rounds = 0;
  while (idle < RSW_IDLE_SCANS * types.size() && rounds < max_rounds && rsw_missing(machines) > 0) begin
    bit fired;
    rsw_core_round(group, types[turn % types.size()], ports[turn % ports.size()], fired);
    turn++;
    if (fired) begin
      rounds++;
      idle = 0;
    end else begin
      idle++;
    end
  end
  $display("reset_sweep: %s, %0d core resets, %0d states of its machines not landed", group, rounds,
           rsw_missing(machines));
endtask

// ------------------------------------------------------------------
// Port and domain resets

// Port reset of port 1 by link down for three cycles, offset cycles after
// the eof of a Sync on port 0, then the first exchanges of the port and the
// first relayed Follow_Up
task automatic rsw_port_round(int offset);
  longint eof_cycle;
  atw_msg_t msg;
  bit found;
  int relay_checked;
  int relay_failed;
  int checked_before;
  string what;
  rel_trim_records(64);
  rel_wait_rx(0, `ATW_MSG_SYNC, 8 * RSW_SYNC_CYCLES, eof_cycle, msg, found);
  if (!found) begin
    inst[0].error("port round: no Sync on port 0");
    return;
  end
  while (inst[0].cycle < eof_cycle + offset) rel_after_tick();
  rsw_rounds++;
  what = $sformatf("port round %0d, port 1 reset %0d cycles after the eof of a Sync on port 0", rsw_rounds, offset);
  $display("reset_sweep: %s", what);
  relay_checked = inst[0].relay_checked;
  relay_failed = inst[0].relay_failed;
  inst[0].link_up[1] = 0;
  rel_after_tick(3);
  inst[0].link_up[1] = 1;
  rsw_port_resets++;
  checked_before = rrec_first_checked;
  rrec_check_first(1, what);
  rsw_first_checked += rrec_first_checked - checked_before;
  checked_before = rrec_relay_rounds;
  rrec_check_relay(what, relay_checked, relay_failed);
  rsw_relay_rounds += rrec_relay_rounds - checked_before;
endtask

// Domain reset of domain 0 by DOM_RESET, held for 8 cycles, then the relock
task automatic rsw_dom_reset(string what);
  int relay_checked;
  int relay_failed;
  logic [31:0] status;
  rsw_rounds++;
  apb_read(0, SERVO_STATUS(0), status);
  $display("reset_sweep: round %0d, %s, servo STATUS %h", rsw_rounds, what, status);
  apb_write(0, DOM_RESET, 32'h1);
  wait_cycles(0, 8);
  apb_write(0, DOM_RESET, 32'h0);
  rsw_dom_resets++;
  apb_read(0, SERVO_STATUS(0), status);
  if (status[1:0] != `ATW_SERVO_FREE && status[1:0] != `ATW_SERVO_ACQUIRE) begin
    inst[0].error($sformatf("%s: servo STATUS %h right after the domain reset, free-run or acquire expected", what,
                            status));
  end
endtask

// ------------------------------------------------------------------
// Timing I/O engine

// Two periodic outputs and a gate of domain 0, which the engine aligns when
// they are enabled and advances at every start
task automatic rsw_io_setup();
  apb_write(0, CLOCK_ID_LO, inst[0].clock_id[31:0]);
  apb_write(0, CLOCK_ID_HI, inst[0].clock_id[63:32]);
  inst[0].clock_id_written = 1;
  for (int d = 0; d < ND; d++) apb_write(0, DOM_CFG(d), dom_cfg_value(1, d));
  domain_command(0, CMD_LOAD, 100, 999_990_000, 32'h0);
  wait_cycles(0, 20);
  io_reset_models();
  io_checking = 1;
  io_out_setup(0, 0, io_time(95, 0), 1_000_000_000, 2_000);
  io_out_setup(1, 0, io_time(100, 1_234), 2_000, 500);
  io_out_setup(2, 0, io_time(100, 77), 3_125, 1_000);
  io_gate_setup(0, 0, io_time(100, 400), 4_000);
endtask

// Starts checked on every running generator since the counts given
task automatic rsw_io_wait_starts(string what, int starts[IO_NUM_GEN], int needed);
  longint start;
  bit done;
  start = inst[0].cycle;
  done = 0;
  while (!done && inst[0].cycle - start < 20_000) begin
    wait_cycles(0, 64);
    done = 1;
    for (int g = 0; g < IO_NUM_GEN; g++) begin
      if (io_gen[g].running && io_gen[g].period < 100_000 && io_gen[g].starts - starts[g] < needed) done = 0;
    end
  end
  for (int g = 0; g < IO_NUM_GEN; g++) if (io_gen[g].running) rsw_io_starts += io_gen[g].starts - starts[g];
  if (!done) inst[0].error($sformatf("%s: fewer than %0d starts on a generator", what, needed));
endtask

// Enable the outputs and step their domain, reset the core in the first
// cycle after that whose engine state is new, then set the outputs up again and check their starts
// against the model
task automatic rsw_io_round(output bit fired);
  int starts[IO_NUM_GEN];
  longint from;
  string what;
  fired = 0;
  rsw_io_setup();

  // Step domain 0 by 1 us, so the engine aligns every generator again, one
  // after the other, and the scan starts inside that work
  domain_command(0, CMD_STEP, 0, 1_000, 32'h0);
  from = inst[0].cycle;
  while (inst[0].cycle <= from + RSW_SCAN) begin
    if (rsw_new_state()) begin
      rsw_rounds++;
      rsw_io_rounds++;
      what = $sformatf("io round %0d, core reset %0d cycles into the scan", rsw_rounds, inst[0].cycle - from);
      $display("reset_sweep: %s", what);
      io_checking = 0;
      rsw_core_reset();
      rsw_io_setup();
      for (int g = 0; g < IO_NUM_GEN; g++) starts[g] = io_gen[g].starts;
      rsw_io_wait_starts(what, starts, 4);
      fired = 1;
      return;
    end
    rel_after_tick();
  end
endtask

// ------------------------------------------------------------------

task automatic rsw_start();
  rsw_rounds = 0;
  rsw_core_resets = 0;
  rsw_port_resets = 0;
  rsw_dom_resets = 0;
  rsw_first_checked = 0;
  rsw_relay_rounds = 0;
  rsw_relocks = 0;
  rsw_relock_max = 0;
  rsw_balances = 0;
  rsw_io_rounds = 0;
  rsw_io_starts = 0;
  rrec_checks_open = 0;
  rrec_first_checked = 0;
  rrec_relay_rounds = 0;
  for (int m = 0; m < RSW_MACHINES; m++) begin
    rsw_landed[m] = 0;
    rsw_ran[m] = 0;
  end
  rsw_list();
  fork
    rsw_monitor();
  join_none
endtask

task automatic test_reset_sweep();
  string group;
  int machines[$];
  int types[$];
  int ports[$];
  hops = 1;
  if (!$value$plusargs("RSW_GROUP=%s", group)) group = "pdelay";
  rsw_start();
  $display("reset_sweep: group %s, Sync interval %0d cycles, servo gains x%0d", group, RSW_SYNC_CYCLES, RSW_GAIN);

  if (group == "io") begin
    start_watchdog(1_500_000);
    build_line(1, 40.0);
    gm.enabled = 0;
    gm.initiate_pdelay = 0;
    power_up(1);
    fork
      monio_record();
    join_none
    wait_cycles(0, 4);
    rsw_io_setup();
    begin
      int none[IO_NUM_GEN];
      foreach (none[g]) none[g] = 0;
      rsw_io_wait_starts("before the first reset", none, 4);
    end
    machines = '{RSW_IO, RSW_ARITH};
    begin
      int idle;
      idle = 0;
      while (idle < RSW_IDLE_SCANS && rsw_io_rounds < 40 && rsw_missing(machines) > 0) begin
        bit fired;
        rsw_io_round(fired);
        idle = fired ? 0 : idle + 1;
      end
    end
    io_report("reset_sweep");
    $display("reset_sweep: %0d output starts checked", rsw_io_starts);
    if (rsw_io_starts == 0) inst[0].error("no output start checked");
  end else begin
    start_watchdog(6_000_000);
    rsw_line();
    power_up(1);
    rsw_configure();
    gm.run();
    partner.run();
    wait_cycles(0, 2 * RREC_PD_INTERVAL);
    for (int p = 0; p < 2; p++) check_pdelay_registers(0, p);
    rsw_wait_lock("start");

    if (group == "pdelay") begin
      // Jobs of the peer delay calculator and its divide, after either port's
      // Pdelay_Resp_Follow_Up
      types = '{`ATW_MSG_PDELAY_RFU, `ATW_MSG_PDELAY_RFU};
      ports = '{0, 1};
      machines = '{RSW_PD_CALC, RSW_ARITH};
      rsw_core_group("pdelay", types, ports, machines, 40);
    end else if (group == "sync") begin
      // Jobs of the sync sequencer, the relay and the servo engine, after a
      // Sync and after its Follow_Up
      types = '{`ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP};
      ports = '{0};
      machines = '{RSW_SYNC_SEQ, RSW_SERVO, RSW_RELAY, RSW_FRONT};
      rsw_core_group("sync", types, ports, machines, 40);
    end else if (group == "domain") begin
      logic [31:0] first[$];
      longint first_queued[$];
      longint first_done[$];
      int prep;

      // Find the cycle after a Sync on port 0 in which the builder of port 1
      // prepares the relayed Sync, then sweep port 1 resets across it until
      // one lands in that state
      prep = -1;
      for (int attempt = 0; attempt < 4 && prep < 0; attempt++) begin
        longint eof_cycle;
        atw_msg_t msg;
        bit found;
        rel_wait_rx(0, `ATW_MSG_SYNC, 8 * RSW_SYNC_CYCLES, eof_cycle, msg, found);
        while (found && prep < 0 && inst[0].cycle < eof_cycle + 400) begin
          rel_after_tick();
          if (rsw_build_state(1) == 1) prep = int'(inst[0].cycle - eof_cycle);
        end
      end
      $display("reset_sweep: the builder of port 1 prepares the relayed Sync %0d cycles after the Sync's eof", prep);
      if (prep < 0) inst[0].error("the builder of port 1 was not seen preparing a relayed Sync");
      for (int offset = (prep > 8) ? prep - 8 : 0; offset <= prep + 2 && !rsw_landed[RSW_BUILD][1]; offset++) begin
        rsw_port_round(offset);
      end

      // Domain resets in locked, acquire and holdover, with the counters
      // balanced over them
      rsw_wait_lock("after the port resets");
      rel_trim_records(64);
      rsw_read_counters(first, first_queued, first_done);
      rsw_dom_reset("domain reset while locked");
      wait_cycles(0, 4 * RSW_SYNC_CYCLES);
      rsw_dom_reset("domain reset while acquiring");
      rsw_wait_lock("after the domain reset in acquire");
      gm.enabled = 0;
      begin
        logic [31:0] status;
        longint start;
        start = inst[0].cycle;
        apb_read(0, SERVO_STATUS(0), status);
        while (status[1:0] != `ATW_SERVO_HOLDOVER && inst[0].cycle - start < 8 * RSW_SYNC_CYCLES) begin
          wait_cycles(0, RSW_SYNC_CYCLES / 4);
          apb_read(0, SERVO_STATUS(0), status);
        end
        if (status[1:0] != `ATW_SERVO_HOLDOVER) begin
          inst[0].error($sformatf("servo STATUS %h 8 Sync intervals after the grandmaster stopped, holdover expected",
                                  status));
        end
      end
      rsw_dom_reset("domain reset in holdover");
      gm.enabled = 1;
      rsw_wait_lock("after the domain reset in holdover");
      begin
        int relay_checked;
        relay_checked = inst[0].relay_checked;
        rrec_check_relay("after the domain resets", relay_checked, inst[0].relay_failed);
        rsw_relay_rounds += (inst[0].relay_checked > relay_checked) ? 1 : 0;
      end
      rsw_balance("after the domain resets", first, first_queued, first_done);
    end else begin
      fail($sformatf("unknown +RSW_GROUP=%s", group));
    end
    for (int p = 0; p < 2; p++) check_pdelay_registers(0, p);
  end

  rsw_report_landings();
  $display("reset_sweep: %0d rounds (%0d core, %0d port and %0d domain resets), %0d published exchanges checked after a reset, %0d first relayed Follow_Ups checked, %0d relocks (slowest %0d Sync intervals), %0d counter balances, %0d I/O rounds",
           rsw_rounds, rsw_core_resets, rsw_port_resets, rsw_dom_resets, rsw_first_checked, rsw_relay_rounds,
           rsw_relocks, rsw_relock_max, rsw_balances, rsw_io_rounds);
  if (rsw_rounds == 0) inst[0].error("no reset applied");
  finish(1);
endtask
