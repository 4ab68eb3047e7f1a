// Engine records after core and port resets (DR-24)

localparam int RREC_PD_INTERVAL = 4000;
localparam int RREC_PD_TIMEOUT = 2000;
localparam int RREC_WINDOW = 3;

typedef struct {
  string what;
  int trigger_type;
  int trigger_port;
  int offset;
  int reset_port;
  int pulses;
} rrec_plan_t;

int rrec_rounds;
int rrec_checks_open;
int rrec_first_checked;
int rrec_relay_rounds;
int rrec_first_cycle_frames;
int rrec_dropped_arrivals;
real rrec_cable_ns[2];

// The settings of configure, with the peer delay interval of the test
// written before CLOCK_ID, so the first request after a core reset is the
// only one until the interval has passed
task automatic rrec_configure();
  apb_write(0, PD_INTERVAL, RREC_PD_INTERVAL);
  apb_write(0, PD_LOG_INTERVAL, 32'(8'(LOG_PDELAY)));
  apb_write(0, PD_TIMEOUT, RREC_PD_TIMEOUT);
  apb_write(0, PD_SELECT, 32'(RREC_WINDOW) << 8);
  for (int p = 0; p < 2; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)});
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  apb_write(0, SYNC_INTERVAL(0), SYNC_CYCLES);
  apb_write(0, SYNC_LOG_INTERVAL(0), 32'(8'(LOG_SYNC)));
  apb_write(0, SYNC_RECEIPT_TIMEOUT(0), 3 * SYNC_CYCLES);
  apb_write(0, ANN_INTERVAL(0), ANNOUNCE_CYCLES);
  apb_write(0, ANN_LOG_INTERVAL(0), 32'(8'(LOG_ANNOUNCE)));
  apb_write(0, ANN_RECEIPT_TIMEOUT(0), 3 * ANNOUNCE_CYCLES);
  apb_write(0, PORT_ROLE(0), (ROLE_SLAVE << 0) | (ROLE_MASTER << 2));
  apb_write(0, DOM_CFG(0), dom_cfg_value(1, 0));
  apb_write(0, CLOCK_ID_LO, inst[0].clock_id[31:0]);
  apb_write(0, CLOCK_ID_HI, inst[0].clock_id[63:32]);
  inst[0].clock_id_written = 1;
  apb_expect(0, ID, `ATW_ID_VALUE, "ID");
endtask

// Sequence number of the last Pdelay_Req that port p sent whole
function automatic logic [15:0] rrec_last_request(int p);
  for (int k = inst[0].tx_records[p].size() - 1; k >= 0; k--) begin
    if (!inst[0].tx_records[p][k].err && inst[0].frame_type(inst[0].tx_records[p][k].data) == `ATW_MSG_PDELAY_REQ) begin
      return inst[0].frame_msg(inst[0].tx_records[p][k].data).seq;
    end
  end
  return 16'd0;
endfunction

// Late response of the neighbour to the request sent before the reset,
// which would complete the old exchange if its record were taken as current
function automatic atw_bytes_t rrec_stale_response(int p, logic [15:0] seq, bit follow_up);
  atw_msg_t msg;
  atw_node responder;
  responder = (p == 0) ? atw_node'(gm) : atw_node'(partner);
  msg = responder.new_msg(follow_up ? `ATW_MSG_PDELAY_RFU : `ATW_MSG_PDELAY_RESP);
  msg.seq = seq;
  msg.req_id = inst[0].port_identity(p);
  msg.origin = atw_fine_to_wts(responder.osc.local_fine(now_ns()) - (follow_up ? 0 : 64'sd3000 <<< 16));
  if (!follow_up) msg.flags[`ATW_FLAG_TWO_STEP] = 1'b1;
  return responder.frame_of(msg);
endfunction

// Change the cable of port p (both for -1) between a long and a short one,
// so that a result kept from before the reset is far from the one after it
function automatic void rrec_swap_cable(int p);
  for (int l = 0; l < 2; l++) begin
    if (p >= 0 && l != p) continue;
    rrec_cable_ns[l] = (rrec_cable_ns[l] > 200.0) ? 40.0 : 400.0;
    link[l].set_delay(rrec_cable_ns[l], 0.0);
  end
  gm.link_mean_ns = rrec_cable_ns[0];
  partner.link_mean_ns = rrec_cable_ns[1];
endfunction

// Wait until PHY RX of port p has been idle for an inter-frame gap
task automatic rrec_wait_rx_idle(int p);
  while (inst[0].rx_frame[p] != null ||
         now_ns() < inst[0].rx_last_eof_ns[p] + 20.0 * inst[0].rx_wire[p].byte_ns() + 12.5) begin
    rel_after_tick();
  end
endtask

// Drop the frames that would reach the port within the next cycles, as if
// they had come while the link was down, so the test's frame is the first
function automatic void rrec_drop_arrivals(int p, real ahead_ns);
  while (inst[0].rx_wire[p].stream.size() > 0 &&
         inst[0].rx_wire[p].stream[0].arrive_ns <= now_ns() + ahead_ns) begin
    void'(inst[0].rx_wire[p].stream.pop_front());
    rrec_dropped_arrivals++;
  end
endfunction

// Read the published results of port p
task automatic rrec_read(int p, output atw_ivl_t mld, output int ratio, output logic [31:0] status);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] value;
  apb_read(0, MEAN_LINK_DELAY_LO(p), low);
  apb_read(0, MEAN_LINK_DELAY_HI(p), high);
  apb_read(0, NRR(p), value);
  apb_read(0, PD_STATUS(p), status);
  mld = {high, low};
  ratio = int'(value);
endtask

// Compare the first two published exchanges after a reset with the model,
// which starts from the values the specification gives after a port reset
task automatic rrec_check_first(int p, string what);
  atw_ivl_t mld;
  int ratio;
  logic [31:0] status;
  longint start;
  start = inst[0].cycle;
  for (int exchange = 1; exchange <= 2; exchange++) begin
    atw_pd_state_t state;
    atw_ivl_t diff;
    while (inst[0].pd_hist[p].size() < 2 * exchange && inst[0].cycle - start < 12 * RREC_PD_INTERVAL) begin
      wait_cycles(0, 16);
    end
    if (inst[0].pd_hist[p].size() < 2 * exchange) begin
      inst[0].error($sformatf("%s: port %0d completed %0d exchanges after the reset", what, p,
                              inst[0].pd_hist[p].size() / 2));
      return;
    end

    // Read once the calculator and the divide are done, before the next exchange
    state = inst[0].pd_hist[p][2 * exchange - 1];
    wait_cycles(0, 400);
    rrec_read(p, mld, ratio, status);
    diff = mld - state.mld;
    $display("records_reset: %s, port %0d exchange %0d after the reset: meanLinkDelay %0.4f ns (model %0.4f), NRR %0d (model %0d), status %h",
             what, p, exchange, real'(mld) / 65536.0, real'(state.mld) / 65536.0, ratio, state.nrr_eps, status);
    rrec_first_checked++;
    if (diff > TOLERANCE_LSB || diff < -TOLERANCE_LSB || ratio - state.nrr_eps > 1 || state.nrr_eps - ratio > 1) begin
      inst[0].error($sformatf("%s: port %0d exchange %0d after the reset publishes %0.4f ns and NRR %0d, model %0.4f ns and %0d",
                              what, p, exchange, real'(mld) / 65536.0, ratio, real'(state.mld) / 65536.0,
                              state.nrr_eps));
    end
    if (status[1] !== 1'b1 || status[2] !== (exchange == 2)) begin
      inst[0].error($sformatf("%s: port %0d STATUS %h after exchange %0d, delay valid 1 and ratio valid %0d expected",
                              what, p, status, exchange, exchange == 2));
    end
  end
endtask

// The next relayed Follow_Up on port 1 is checked against the model after the reset
task automatic rrec_check_relay(string what, int checked_before, int failed_before);
  longint start;
  start = inst[0].cycle;
  while (inst[0].relay_checked == checked_before && inst[0].cycle - start < 6 * SYNC_CYCLES) wait_cycles(0, 64);
  if (inst[0].relay_checked == checked_before) begin
    inst[0].error($sformatf("%s: no Follow_Up relayed within 6 Sync intervals after the reset", what));
  end else if (inst[0].relay_failed == failed_before) begin
    rrec_relay_rounds++;
  end
endtask

// Port reset of port p by link down, count pulses of 2 cycles. A stale
// response enters the port in the first cycle after each pulse, and an APB
// read of the port's meanLinkDelay starts in the first cycle after the last.
task automatic rrec_port_pulses(int p, int count, string what, logic [31:0] epochs_before);
  logic [15:0] seq;
  logic [31:0] epochs_after;
  logic [31:0] first_read;
  longint release_cycle;
  int records;
  seq = rrec_last_request(p);
  for (int n = 0; n < count; n++) begin
    bit last;
    last = (n == count - 1);
    rrec_wait_rx_idle(p);
    inst[0].link_up[p] = 0;
    if (n == 0) rrec_swap_cable(p);
    rel_after_tick(3);
    inst[0].link_up[p] = 1;
    rrec_drop_arrivals(p, 40.0);

    // The tick after this one is the first cycle after the reset ends
    rel_after_tick();
    release_cycle = inst[0].cycle + 1;
    records = inst[0].rx_records[p].size();
    rel_push_rx(p, rrec_stale_response(p, seq, 0));
    if (last) begin
      fork
        begin
          apb_read(0, MEAN_LINK_DELAY_LO(p), first_read);
          if (first_read !== 32'd0) begin
            inst[0].error($sformatf("%s: meanLinkDelay of port %0d reads %h in the first cycle after the reset, 0 expected",
                                    what, p, first_read));
          end
        end
      join_none
    end
    rel_after_tick(60);
    if (inst[0].rx_records[p].size() > records && inst[0].rx_records[p][records].sof_cycle == release_cycle) begin
      rrec_first_cycle_frames++;
    end else begin
      inst[0].error($sformatf("%s: the frame after pulse %0d did not start in the first cycle after the reset", what, n));
    end
  end
  rel_push_rx(p, rrec_stale_response(p, seq, 1));
  apb_read(0, EPOCHS, epochs_after);
  if (4'(epochs_after[4*p+:4] - epochs_before[4*p+:4]) != 4'(count)) begin
    inst[0].error($sformatf("%s: port %0d epoch went from %0d to %0d over %0d resets", what, p,
                            epochs_before[4*p+:4], epochs_after[4*p+:4], count));
  end
  $display("records_reset: %s, %0d resets of port %0d, epoch %0d to %0d, cables now %0.0f ns", what, count, p,
           epochs_before[4*p+:4], epochs_after[4*p+:4], rrec_cable_ns[p]);
endtask

// One round: wait for a trigger frame on port trigger_port, let offset
// cycles pass so that the engine is inside the job it started, then reset
task automatic rrec_round(string what, int trigger_type, int trigger_port, int offset, int reset_port,
                          int pulses);
  longint eof_cycle;
  atw_msg_t msg;
  bit found;
  int relay_checked;
  int relay_failed;
  logic [31:0] epochs;
  rrec_rounds++;
  rel_trim_records(64);
  apb_read(0, EPOCHS, epochs);
  rel_wait_rx(trigger_port, trigger_type, 4 * SYNC_CYCLES, eof_cycle, msg, found);
  if (!found) begin
    inst[0].error($sformatf("%s: no trigger frame of messageType %0d on port %0d", what, trigger_type, trigger_port));
    return;
  end
  while (inst[0].cycle < eof_cycle + offset) rel_after_tick();
  relay_checked = inst[0].relay_checked;
  relay_failed = inst[0].relay_failed;
  if (reset_port < 0) rrec_core_reset(what);
  else rrec_port_pulses(reset_port, pulses, what, epochs);

  // Both ports after a core reset, at once because each is read between its own exchanges
  for (int p = 0; p < 2; p++) begin
    automatic int port = p;
    if (reset_port < 0 || reset_port == p) begin
      rrec_checks_open++;
      fork
        begin
          rrec_check_first(port, what);
          rrec_checks_open--;
        end
      join_none
    end
  end
  while (rrec_checks_open > 0) wait_cycles(0, 16);
  rrec_check_relay(what, relay_checked, relay_failed);
  for (int p = 0; p < 2; p++) check_pdelay_registers(0, p);
endtask

// Core reset of a few cycles, a stale response on port 0 and an APB read in
// the first cycle after it, then the configuration again
task automatic rrec_core_reset(string what);
  logic [15:0] seq;
  logic [31:0] first_read;
  seq = rrec_last_request(0);
  rrec_wait_rx_idle(0);
  inst[0].set_reset(0);
  rrec_swap_cable(-1);
  rel_after_tick(3);
  fork
    begin
      apb_read(0, MEAN_LINK_DELAY_LO(0), first_read);
      if (first_read !== 32'd0) begin
        inst[0].error($sformatf("%s: meanLinkDelay of port 0 reads %h in the first cycle after core reset, 0 expected",
                                what, first_read));
      end
    end
  join_none
  inst[0].release_request = 1;
  rrec_drop_arrivals(0, 40.0);

  // Port resets end one cycle after the core reset
  rel_after_tick();
  rel_push_rx(0, rrec_stale_response(0, seq, 0));
  rel_after_tick(20);
  rel_push_rx(0, rrec_stale_response(0, seq, 1));
  rrec_configure();
  $display("records_reset: %s, core reset, cables now %0.0f and %0.0f ns", what, rrec_cable_ns[0], rrec_cable_ns[1]);
endtask

task automatic test_records_reset();
  rrec_plan_t plan[$];
  start_watchdog(900_000);
  hops = 1;
  rrec_rounds = 0;
  rrec_checks_open = 0;
  rrec_first_checked = 0;
  rrec_relay_rounds = 0;
  rrec_first_cycle_frames = 0;
  rrec_dropped_arrivals = 0;
  rrec_cable_ns[0] = 40.0;
  rrec_cable_ns[1] = 40.0;
  build_line(1, 40.0);
  gm.osc.set_freq_ppm(60.0);
  partner.osc.set_freq_ppm(-70.0);
  set_oscillator(inst[0].osc, 50.0, 0.0);

  // The neighbours check the responder against the cable, which the test
  // changes while their exchanges are open
  gm.pd_tolerance_ns = 1000.0;
  partner.pd_tolerance_ns = 1000.0;
  gm.pdelay_interval_ns = 60_000.0;
  partner.pdelay_interval_ns = 60_000.0;
  inst[0].keep_records = 1;
  for (int p = 0; p < 2; p++) inst[0].pd_model[p].select_window = RREC_WINDOW;
  power_up(1);
  rrec_configure();
  gm.run();
  partner.run();
  wait_ns(4.0 * SYNC_NS);
  for (int p = 0; p < 2; p++) check_pdelay_registers(0, p);

  // Core resets inside a pdelay job and inside a pair job, port resets
  // inside the jobs of the pdelay and the sync engine, and a whole turn of
  // the 4-bit port epoch between two exchanges and one more
  plan.push_back('{"core reset after Pdelay_Resp_Follow_Up", `ATW_MSG_PDELAY_RFU, 0, 6, -1, 0});
  plan.push_back('{"core reset after Follow_Up", `ATW_MSG_FOLLOW_UP, 0, 30, -1, 0});
  for (int k = 0; k < 5; k++) begin
    plan.push_back('{$sformatf("port 0 reset %0d cycles after Pdelay_Resp_Follow_Up", 4 + 9 * k), `ATW_MSG_PDELAY_RFU,
                     0, 4 + 9 * k, 0, 1});
  end
  for (int k = 0; k < 3; k++) begin
    plan.push_back('{$sformatf("port 1 reset %0d cycles after Pdelay_Resp_Follow_Up", 2 + 11 * k), `ATW_MSG_PDELAY_RFU,
                     1, 2 + 11 * k, 1, 1});
  end
  plan.push_back('{"port 0 reset 28 cycles after Follow_Up", `ATW_MSG_FOLLOW_UP, 0, 28, 0, 1});
  plan.push_back('{"port 1 reset 40 cycles after Follow_Up", `ATW_MSG_FOLLOW_UP, 0, 40, 1, 1});
  for (int p = 0; p < 2; p++) begin
    for (int count = 16; count <= 17; count++) begin
      plan.push_back('{$sformatf("%0d resets of port %0d", count, p), `ATW_MSG_PDELAY_RFU, p, 10, p, count});
    end
  end
  foreach (plan[k]) begin
    rrec_round(plan[k].what, plan[k].trigger_type, plan[k].trigger_port, plan[k].offset, plan[k].reset_port,
               plan[k].pulses);
  end

  $display("records_reset: %0d rounds, %0d published exchanges checked right after a reset, %0d rounds with a checked first relayed Follow_Up, %0d frames in the first cycle after a reset, %0d neighbour frames dropped at a reset",
           rrec_rounds, rrec_first_checked, rrec_relay_rounds, rrec_first_cycle_frames, rrec_dropped_arrivals);
  if (rrec_first_checked < 2 * (rrec_rounds + 2)) inst[0].error("fewer published exchanges checked than rounds");
  if (rrec_relay_rounds < rrec_rounds) inst[0].error("a round without a correct first relayed Follow_Up");
  finish(1);
endtask
