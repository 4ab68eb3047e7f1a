// Pdelay_Req withdrawal on a clear of PD_CFG.ENABLE

localparam int PDEN_INTERVAL = 10000;
localparam int PDEN_TIMEOUT = 5000;
localparam int PDEN_OFF_INTERVALS = 5;

// A request that falls due at once must start on an idle PHY TX within this
// many cycles, a tenth of the interval
localparam int PDEN_PROMPT = 1000;

// Pdelay_Req frames of ports 0 and 1 on PHY TX, with their sof cycle and sequenceId
longint pden_sof[2][$];
logic [15:0] pden_seq[2][$];
int pden_serial;

// ENABLE is clear, so the engine drops every Pdelay message
bit pden_off;

// Counters of ports 0 and 1 read by pden_read_counts
logic [31:0] pden_tx_req[2];
logic [31:0] pden_lost[2];

// Drop the model's open exchanges, which the clear of ENABLE abandons
function automatic void pden_abandon_model();
  for (int p = 0; p < 2; p++) begin
    inst[0].pd_t1_cycle[p].delete();
    inst[0].pd_t1_phase[p].delete();
    inst[0].pd_t2[p].delete();
    inst[0].pd_t4[p].delete();
  end
endfunction

// Record every Pdelay_Req that ends without err on PHY TX of ports 0 and 1.
// While ENABLE is clear, drop each exchange that the model opens, so that it
// takes no answer that the engine drops.
task automatic pden_monitor();
  int seen[2];
  for (int p = 0; p < 2; p++) seen[p] = inst[0].pd_req_sent[p];
  forever begin
    rel_after_tick();
    if (pden_off) pden_abandon_model();
    for (int p = 0; p < 2; p++) begin
      if (inst[0].pd_req_sent[p] != seen[p]) begin
        seen[p] = inst[0].pd_req_sent[p];
        pden_sof[p].push_back(inst[0].pd_req_sof[p]);
        pden_seq[p].push_back(inst[0].pd_req_seq[p]);
      end
    end
  end
endtask

task automatic pden_read_counts();
  for (int p = 0; p < 2; p++) begin
    apb_read(0, PD_PORT(p, 'h10), pden_tx_req[p]);
    apb_read(0, PD_LOST(p), pden_lost[p]);
  end
endtask

// Clear ENABLE and give the cycle in which the write began
task automatic pden_disable(output longint first);
  first = inst[0].cycle;
  apb_write(0, PD_CFG, 0);
  pden_off = 1;
  pden_abandon_model();
endtask

// Keep ENABLE clear for PDEN_OFF_INTERVALS intervals from cycle first. No
// Pdelay_Req may start in that time, no request may be taken (TX_REQ as in
// pden_tx_req), LOST must stay as lost_before and asCapable must be clear.
task automatic pden_off_window(string label, longint first, logic [31:0] lost_before[2]);
  logic [31:0] tx_req_before[2];
  logic [31:0] status;
  tx_req_before = pden_tx_req;
  while (inst[0].cycle < first + longint'(PDEN_OFF_INTERVALS) * PDEN_INTERVAL) wait_cycles(0, 500);
  pden_read_counts();
  for (int p = 0; p < 2; p++) begin
    int started;
    started = 0;
    foreach (pden_sof[p][k]) if (pden_sof[p][k] >= first) started++;
    apb_read(0, PD_STATUS(p), status);
    $display("pdelay_enable: %s, port %0d after %0d cycles with ENABLE clear: %0d Pdelay_Req started, TX_REQ %0d (%0d before), LOST %0d (%0d before), PD_STATUS %h",
             label, p, inst[0].cycle - first, started, pden_tx_req[p], tx_req_before[p], pden_lost[p],
             lost_before[p], status);
    if (started != 0) begin
      inst[0].error($sformatf("%s: port %0d started %0d Pdelay_Req while ENABLE was clear, the first with its sof %0d cycles after the write began",
                              label, p, started, pden_sof[p][$] - first));
    end
    if (pden_tx_req[p] != tx_req_before[p]) begin
      inst[0].error($sformatf("%s: port %0d TX_REQ moved from %0d to %0d while ENABLE was clear", label, p,
                              tx_req_before[p], pden_tx_req[p]));
    end
    if (pden_lost[p] != lost_before[p]) begin
      inst[0].error($sformatf("%s: port %0d LOST moved from %0d to %0d while ENABLE was clear", label, p,
                              lost_before[p], pden_lost[p]));
    end
    if (status[0] !== 1'b0) inst[0].error($sformatf("%s: port %0d asCapable with ENABLE clear (PD_STATUS %h)", label, p, status));
  end
endtask

// Set ENABLE and check that the first Pdelay_Req of ports 0 and 1 starts
// within PDEN_PROMPT cycles of the write with the expected sequenceId
task automatic pden_enable(string label, logic [15:0] expected[2]);
  int count[2];
  longint start;
  for (int p = 0; p < 2; p++) count[p] = pden_sof[p].size();
  start = inst[0].cycle;
  pden_off = 0;
  apb_write(0, PD_CFG, 1);
  while ((pden_sof[0].size() == count[0] || pden_sof[1].size() == count[1]) &&
         inst[0].cycle - start < 3 * PDEN_PROMPT) begin
    rel_after_tick();
  end
  for (int p = 0; p < 2; p++) begin
    longint latency;
    logic [15:0] seq;
    if (pden_sof[p].size() == count[p]) begin
      inst[0].error($sformatf("%s: port %0d sent no Pdelay_Req within %0d cycles of the write that set ENABLE (interval %0d cycles)",
                              label, p, 3 * PDEN_PROMPT, PDEN_INTERVAL));
      continue;
    end
    latency = pden_sof[p][count[p]] - start;
    seq = pden_seq[p][count[p]];
    $display("pdelay_enable: %s, port %0d first Pdelay_Req after ENABLE set: sof %0d cycles after the write began, sequenceId %0d (expected %0d)",
             label, p, latency, seq, expected[p]);
    if (latency > PDEN_PROMPT) begin
      inst[0].error($sformatf("%s: port %0d first Pdelay_Req after ENABLE set started %0d cycles after the write, %0d allowed",
                              label, p, latency, PDEN_PROMPT));
    end
    if (seq !== expected[p]) begin
      inst[0].error($sformatf("%s: port %0d first Pdelay_Req after ENABLE set carries sequenceId %0d, expected %0d",
                              label, p, seq, expected[p]));
    end
  end
endtask

// Expect the sequenceId after the last Pdelay_Req seen on each port
function automatic void pden_next_seq(output logic [15:0] expected[2]);
  for (int p = 0; p < 2; p++) expected[p] = (pden_seq[p].size() > 0) ? pden_seq[p][$] + 16'd1 : 16'd1;
endfunction

// Wait for five published exchanges of each port in the model, then compare
// the registers between exchanges and check that LOST kept lost_before
task automatic pden_recovered(string label, logic [31:0] lost_before[2]);
  longint states[2];
  longint start;
  for (int p = 0; p < 2; p++) states[p] = inst[0].pd_states[p];
  start = inst[0].cycle;
  while ((inst[0].pd_states[0] - states[0] < 10 || inst[0].pd_states[1] - states[1] < 10) &&
         inst[0].cycle - start < 10 * PDEN_INTERVAL) begin
    wait_cycles(0, 500);
  end
  wait_cycles(0, 1500);
  $display("pdelay_enable: %s, %0d and %0d exchanges published in the model in %0d cycles", label,
           (inst[0].pd_states[0] - states[0]) / 2, (inst[0].pd_states[1] - states[1]) / 2, inst[0].cycle - start);
  for (int p = 0; p < 2; p++) begin
    if (inst[0].pd_states[p] - states[p] < 10) begin
      inst[0].error($sformatf("%s: port %0d published %0d exchanges in the model within 10 intervals", label, p,
                              (inst[0].pd_states[p] - states[p]) / 2));
    end
    check_pdelay_registers(0, p);
  end
  pden_read_counts();
  for (int p = 0; p < 2; p++) begin
    if (pden_lost[p] != lost_before[p]) begin
      inst[0].error($sformatf("%s: port %0d LOST moved from %0d to %0d after ENABLE was set again", label, p,
                              lost_before[p], pden_lost[p]));
    end
  end
endtask

// After a core reset, clear ENABLE before CLOCK_ID, configure, and keep it
// clear for the off window. The first request after the core reset carries
// sequenceId 1, because none has been sent since the core reset and a
// withdrawn request uses no sequenceId.
task automatic pden_from_reset(string label);
  logic [15:0] expected[2];
  logic [31:0] lost_before[2];
  longint first;
  first = inst[0].release_cycle;
  apb_write(0, PD_CFG, 0);
  pden_off = 1;
  $display("pdelay_enable: %s, PD_CFG written 0 %0d cycles after the reset ended, before CLOCK_ID", label,
           inst[0].cycle - first);
  configure(0);
  apb_write(0, PD_TIMEOUT, PDEN_TIMEOUT);
  apb_write(0, PD_INTERVAL, PDEN_INTERVAL);
  pden_read_counts();
  for (int p = 0; p < 2; p++) begin
    if (pden_tx_req[p] != 0 || pden_lost[p] != 0) begin
      inst[0].error($sformatf("%s: port %0d TX_REQ %0d and LOST %0d after the core reset with ENABLE clear, 0 expected",
                              label, p, pden_tx_req[p], pden_lost[p]));
    end
  end
  lost_before = pden_lost;
  pden_off_window(label, first, lost_before);
  expected[0] = 16'd1;
  expected[1] = 16'd1;
  pden_enable(label, expected);
  pden_recovered(label, lost_before);
endtask

// ENABLE cleared between exchanges, with no request waiting
task automatic pden_idle(string label);
  logic [15:0] expected[2];
  logic [31:0] lost_before[2];
  longint states[2];
  longint start;
  longint first;

  // Wait until both ports have published an exchange
  for (int p = 0; p < 2; p++) states[p] = inst[0].pd_states[p];
  start = inst[0].cycle;
  while ((inst[0].pd_states[0] == states[0] || inst[0].pd_states[1] == states[1]) &&
         inst[0].cycle - start < 3 * PDEN_INTERVAL) begin
    wait_cycles(0, 50);
  end
  wait_cycles(0, 1000);
  pden_read_counts();
  lost_before = pden_lost;
  pden_disable(first);
  $display("pdelay_enable: %s, ENABLE cleared %0d and %0d cycles after the last Pdelay_Req of ports 0 and 1",
           label, first - pden_sof[0][$], first - pden_sof[1][$]);
  pden_read_counts();
  pden_off_window(label, first, lost_before);
  pden_next_seq(expected);
  pden_enable(label, expected);
  pden_recovered(label, lost_before);
endtask

// A Pdelay_Req of port p falls due while PHY TX of the port is held inside a
// 1,500-byte MAC frame, and ENABLE is cleared before the port can take it.
// The port can take a request while the frame is held, so a Pdelay_Req of
// the test's own requester is answered first and its Pdelay_Resp is taken in
// that place. TX_REQ shows whether the Pdelay_Req still waits.
task automatic pden_waiting(string label, int p);
  logic [15:0] expected[2];
  logic [31:0] lost_before[2];
  logic [31:0] taken;
  logic [31:0] resp_before;
  logic [31:0] resp_after;
  atw_msg_t req;
  longint last_sof;
  longint due;
  longint stall;
  longint first;
  int count;
  logic [47:0] dest;

  // Take the due cycle of the next request from the last one
  count = pden_sof[p].size();
  while (pden_sof[p].size() == count) rel_after_tick();
  last_sof = pden_sof[p][$];
  due = last_sof + PDEN_INTERVAL;
  count = pden_sof[p].size();
  while (inst[0].cycle < last_sof + 1500) wait_cycles(0, 100);
  pden_read_counts();
  taken = pden_tx_req[p];

  // Hold PHY TX inside the MAC frame from before the due cycle
  while (inst[0].cycle < due - 3000) wait_cycles(0, 100);
  inst[0].mac_send(p, inst[0].mac_data_frame(p, 1500, 16'hE000 + pden_serial));
  pden_serial++;
  dest = 48'h02_00_00_00_AA_00 | 48'(p);
  stall = -1;
  while (stall < 0 && inst[0].cycle < due - 500) begin
    rel_after_tick();
    if (inst[0].tx_in_frame[p] && inst[0].tx_frame[p].data.size() >= 100 &&
        atw_get(inst[0].tx_frame[p].data, 0, 6) == dest) begin
      inst[0].tx_stall_pct[p] = 100;
      stall = inst[0].cycle;
    end
  end
  if (stall < 0) begin
    inst[0].error($sformatf("%s: the MAC frame of port %0d did not reach PHY TX before the request fell due", label, p));
    return;
  end

  // Have a Pdelay_Resp posted ahead of the due request
  apb_read(0, PD_PORT(p, 'h28), resp_before);
  req = atw_msg_default(`ATW_MSG_PDELAY_REQ);
  req.src_id = {64'h02_00_5E_FF_FE_00_00_01, 16'd1};
  req.seq = 16'(16'h7000 + pden_serial);
  rel_push_rx(p, rel_frame(req));
  while (inst[0].cycle < due - 200) wait_cycles(0, 100);
  apb_read(0, PD_PORT(p, 'h28), resp_after);
  $display("pdelay_enable: %s, port %0d TX_RESP %0d before the request fell due (%0d before the test's Pdelay_Req)",
           label, p, resp_after, resp_before);
  while (inst[0].cycle < due + 2000) wait_cycles(0, 100);

  // Check that the request is still waiting, then withdraw it
  pden_read_counts();
  lost_before = pden_lost;
  $display("pdelay_enable: %s, port %0d PHY TX held from cycle %0d, %0d cycles before the request fell due, TX_REQ %0d (%0d before)",
           label, p, stall, due - stall, pden_tx_req[p], taken);
  if (pden_tx_req[p] != taken || pden_sof[p].size() != count) begin
    inst[0].error($sformatf("%s: port %0d took the request behind the held MAC frame (TX_REQ %0d, %0d before), so none waits when ENABLE is cleared",
                            label, p, pden_tx_req[p], taken));
  end
  pden_disable(first);
  pden_read_counts();
  inst[0].tx_stall_pct[p] = 0;
  pden_off_window(label, first, lost_before);
  pden_next_seq(expected);
  pden_enable(label, expected);
  pden_read_counts();
  for (int q = 0; q < 2; q++) begin
    if (pden_lost[q] != lost_before[q]) begin
      inst[0].error($sformatf("%s: port %0d LOST moved from %0d to %0d", label, q, lost_before[q], pden_lost[q]));
    end
  end
endtask

// ENABLE cleared while the Pdelay_Req of port p is on PHY TX, so its
// exchange is open. The request was taken, so it is sent and uses its
// sequenceId, and the exchange is abandoned without a count in LOST.
task automatic pden_open(string label, int p);
  logic [15:0] expected[2];
  logic [31:0] lost_before[2];
  longint first;
  longint sof;
  int count;
  pden_read_counts();
  lost_before = pden_lost;
  count = pden_sof[p].size();
  sof = -1;
  while (sof < 0) begin
    rel_after_tick();
    if (inst[0].tx_in_frame[p] && inst[0].tx_frame[p].data.size() >= 16 &&
        inst[0].tx_frame[p].data.size() < 40 && atw_get(inst[0].tx_frame[p].data, 0, 6) == `ATW_PTP_DA &&
        inst[0].tx_frame[p].data[14][3:0] == `ATW_MSG_PDELAY_REQ) begin
      sof = inst[0].tx_sof_cycle[p];
    end
  end
  pden_disable(first);

  // Wait for the frame's end. The monitor drops its exchange from the model.
  while (pden_sof[p].size() == count && inst[0].cycle - first < 200) rel_after_tick();
  $display("pdelay_enable: %s, ENABLE cleared %0d cycles after the sof of Pdelay_Req %0d on port %0d",
           label, first - sof, (pden_sof[p].size() > count) ? pden_seq[p][$] : 16'd0, p);
  if (pden_sof[p].size() == count || pden_sof[p][$] != sof) begin
    inst[0].error($sformatf("%s: port %0d Pdelay_Req taken before ENABLE was cleared did not end without err", label, p));
  end
  pden_read_counts();
  pden_off_window(label, first, lost_before);
  pden_next_seq(expected);
  pden_enable(label, expected);
  pden_recovered(label, lost_before);
endtask

task automatic test_pdelay_enable();
  start_watchdog(1_500_000);
  hops = 1;
  pden_serial = 0;
  pden_off = 0;
  build_line(1, 100.0);
  gm.enabled = 0;
  gm.osc.set_freq_ppm(30.0);
  partner.osc.set_freq_ppm(-40.0);
  set_oscillator(inst[0].osc, 50.0, 0.0);
  link[0].set_delay(120.0, 0.0);
  link[1].set_delay(250.0, 0.0);
  gm.link_mean_ns = 120.0;
  partner.link_mean_ns = 250.0;
  power_up(1);
  fork
    pden_monitor();
  join_none
  gm.run();
  partner.run();

  $display("pdelay_enable: ENABLE clear from the power-up reset");
  pden_from_reset("after power-up");

  $display("pdelay_enable: ENABLE cleared between exchanges");
  pden_idle("between exchanges");

  for (int p = 0; p < 2; p++) begin
    $display("pdelay_enable: port %0d request waiting behind a held MAC frame", p);
    pden_waiting($sformatf("port %0d request waiting", p), p);
  end

  $display("pdelay_enable: ENABLE cleared with the exchange of port 1 open");
  pden_open("exchange open", 1);

  $display("pdelay_enable: core reset");
  tcr_may_cut();
  inst[0].set_reset(0);
  rel_after_tick(5);
  inst[0].set_reset(1);
  wait_cycles(0, 20);
  pden_from_reset("after a core reset");
  finish(1);
endtask
