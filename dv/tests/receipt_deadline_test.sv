// Sync receipt timeout with a Sync next to its deadline (DR-26)

localparam int RDL_TIMEOUT = 4000;

typedef struct {
  string label;
  int offset;
  int verdict;
  bit two_step;
} rdl_plan_t;

int rdl_trials;
int rdl_before_checked;
int rdl_after_checked;

// Send one Sync (with its Follow_Up when two-step) from the grandmaster model
// and give the eof cycle of the Sync on PHY RX of port 0
task automatic rdl_send(output longint eof_cycle, output longint sent_cycle);
  atw_msg_t msg;
  bit found;
  sent_cycle = inst[0].cycle;
  fork
    gm.send_sync();
  join_none
  rel_wait_rx(0, `ATW_MSG_SYNC, 2000, eof_cycle, msg, found);
  if (!found) inst[0].error("the grandmaster's Sync never reached port 0");
endtask

// One trial: Sync A restarts the receipt timer, Sync B ends offset cycles
// before (negative) or after the end of A plus the timeout. Both find the
// engine idle, so the delay from eof to acceptance is the same for A and B
// up to a descriptor read of another class (12 cycles), and B is accepted
// offset cycles from A's deadline within that. A trial whose B ended off
// its aim is run again.
task automatic rdl_trial(string label, int offset, output longint actual);
  longint eof_a;
  longint eof_b;
  longint sent;
  longint latency;
  int verdict;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] slave_status;
  logic [31:0] flag_between;
  bit flag_checked;
  rdl_trials++;
  rel_trim_records(16);
  rdl_send(eof_a, sent);
  latency = eof_a - sent;
  rel_after_tick(300);
  apb_read(0, SYNC_RECEIPT_TIMEOUTS(0), count_before);

  // Look at PTSF-lossSync well past the deadline, before a late B arrives
  flag_checked = 0;
  if (offset > 400) begin
    while (inst[0].cycle < eof_a + RDL_TIMEOUT + 300) rel_after_tick();
    apb_read(0, SYNC_SLAVE_PORT(0), flag_between);
    flag_checked = 1;
  end
  while (inst[0].cycle < eof_a + RDL_TIMEOUT + offset - latency) rel_after_tick();
  rdl_send(eof_b, sent);
  actual = eof_b - eof_a - RDL_TIMEOUT;
  rel_after_tick(300);
  apb_read(0, SYNC_RECEIPT_TIMEOUTS(0), count_after);
  apb_read(0, SYNC_SLAVE_PORT(0), slave_status);
  $display("receipt_deadline: %s, B ends %0d cycles from A's end plus the timeout, RECEIPT_TIMEOUT +%0d, SLAVE_PORT %h",
           label, actual, count_after - count_before, slave_status);
  if (slave_status[9] !== 1'b0) inst[0].error($sformatf("%s: PTSF-lossSync set after Sync B was accepted", label));

  // Judge by where B really ended: a frame ahead of it on the wire can push it later
  verdict = (actual <= -12) ? 0 : (actual >= 96) ? 1 : 2;
  if (verdict == 0) begin
    rdl_before_checked++;
    if (count_after != count_before) begin
      inst[0].error($sformatf("%s: receipt timeout counted for a Sync that ended %0d cycles before A's end plus the timeout",
                              label, -actual));
    end
  end else if (verdict == 1) begin
    rdl_after_checked++;
    if (count_after - count_before != 1) begin
      inst[0].error($sformatf("%s: %0d receipt timeouts for a Sync that ended %0d cycles after A's end plus the timeout, 1 expected",
                              label, count_after - count_before, actual));
    end
    if (flag_checked && flag_between[9] !== 1'b1) begin
      inst[0].error($sformatf("%s: PTSF-lossSync clear 300 cycles after the deadline (SLAVE_PORT %h)", label,
                              flag_between));
    end
  end else if (count_after - count_before > 1) begin
    inst[0].error($sformatf("%s: %0d receipt timeouts for one deadline", label, count_after - count_before));
  end
endtask

task automatic test_receipt_deadline();
  rdl_plan_t plan[$];
  start_watchdog(500_000);
  hops = 1;
  rdl_trials = 0;
  rdl_before_checked = 0;
  rdl_after_checked = 0;
  build_line(1, 100.0);
  gm.enabled = 0;
  gm.follow_up_gap_ns = 1.0;
  set_oscillator(inst[0].osc, 50.0, 0.0);
  inst[0].keep_records = 1;
  power_up(1);
  configure(0);
  apb_write(0, PD_INTERVAL, 8000);
  apb_write(0, PD_TIMEOUT, 4000);
  apb_write(0, SYNC_RECEIPT_TIMEOUT(0), RDL_TIMEOUT);
  gm.run();
  partner.run();
  wait_capable(0, 20_000.0, "receipt_deadline");

  // One-step Syncs, each a pair job of its own, so the deadline passes inside
  // B's job; then two-step Syncs with the Follow_Up right behind, whose pair
  // job is open at the deadline
  for (int offset = -48; offset <= -12; offset += 4) plan.push_back('{"one-step", offset, 0, 0});
  for (int offset = -8; offset <= 40; offset += 8) plan.push_back('{"one-step, at the deadline", offset, 2, 0});
  plan.push_back('{"one-step, after the deadline", 96, 1, 0});
  plan.push_back('{"one-step, after the deadline", 420, 1, 0});
  for (int offset = -120; offset <= -40; offset += 8) plan.push_back('{"two-step", offset, 0, 1});
  plan.push_back('{"two-step, after the deadline", 96, 1, 1});
  plan.push_back('{"two-step, after the deadline", 420, 1, 1});
  foreach (plan[k]) begin
    longint actual;
    gm.two_step = plan[k].two_step;
    for (int attempt = 0; attempt < 3; attempt++) begin
      rdl_trial(plan[k].label, plan[k].offset, actual);
      if (actual - plan[k].offset <= 2 && plan[k].offset - actual <= 2) break;
    end
  end

  $display("receipt_deadline: %0d trials, %0d before the deadline and %0d after it checked", rdl_trials,
           rdl_before_checked, rdl_after_checked);
  finish(1);
endtask
