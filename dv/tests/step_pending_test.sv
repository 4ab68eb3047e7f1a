// APB step with a two-step Sync pending

// Wait for the model to see the next Sync on the slave port
task automatic step_pending_next_sync();
  while (inst[0].sync_pending(8'd0)) wait_cycles(0, 1);
  while (!inst[0].sync_pending(8'd0)) wait_cycles(0, 1);
endtask

task automatic test_step_pending();
  localparam real JUMP_NS = 20000.0;
  logic [31:0] servo_steps_before;
  logic [31:0] servo_steps_after;
  logic [31:0] clock_before;
  logic [31:0] clock_after;
  logic [31:0] stale_before;
  logic [31:0] stale_after;
  logic [31:0] status;
  int epochs_before;
  start_watchdog(5_000_000);
  hops = 1;
  build_line(1, 100.0);
  gm.set_timescale(PTP_EPOCH_SEC + 48'($urandom_range(1000)), real'($urandom_range(999_999_999)));
  gm.osc.set_freq_ppm(-20.0);
  set_oscillator(inst[0].osc, 50.0, 0.0);
  inst[0].steps_allowed[0] = 100;
  power_up(1);
  configure(0);

  // Keep the servo in acquire, where one large sample is stepped at once
  apb_write(0, SERVO_REG(0, 'h1C), 32'h0008_FFFF);
  gm.run();
  partner.run();
  wait_ns(150.0 * SYNC_NS);
  apb_read(0, SERVO_STATUS(0), status);
  $display("step_pending: servo STATUS %h, time error %0.2f ns, %0d steps so far", status,
           inst[0].te_last, inst[0].steps_seen[0]);
  if (inst[0].te_last > 100.0 || inst[0].te_last < -100.0) inst[0].error("servo did not settle before the step");

  // Load the step operand of +20 us
  apb_write(0, SET_FRAC(0), 0);
  apb_write(0, SET_NS(0), 32'(int'(JUMP_NS)));
  apb_write(0, SET_SEC_LO(0), 0);
  apb_write(0, SET_SEC_HI(0), 0);
  apb_read(0, SERVO_STEPS(0), servo_steps_before);
  apb_read(0, STEP_STATUS(0), clock_before);
  apb_read(0, SERVO_STALE(0), stale_before);
  epochs_before = inst[0].steps_seen[0];
  inst[0].steps_allowed[0] = epochs_before + 1;

  // Move the grandmaster by +20 us after one Sync, so the next Sync is 20 us off
  step_pending_next_sync();
  gm.osc.base += ns_to_fine(JUMP_NS);

  // Step the domain by the same amount while that next Sync waits for its Follow_Up
  step_pending_next_sync();
  $display("step_pending: Sync seq %0d pending, APB step of +%0.0f ns", inst[0].pending[8'd0].seq,
           JUMP_NS);
  apb_write(0, CMD(0), CMD_STEP);
  wait_ns(40.0 * SYNC_NS);

  // Check for exactly one step, none by the servo, and time still right
  apb_read(0, SERVO_STEPS(0), servo_steps_after);
  apb_read(0, STEP_STATUS(0), clock_after);
  apb_read(0, SERVO_STALE(0), stale_after);
  apb_read(0, SERVO_STATUS(0), status);
  $display("step_pending: epochs %0d, servo STEPS %0d -> %0d, STEP_STATUS %h -> %h, STALE_DROP %0d -> %0d, STATUS %h, time error %0.2f ns",
           inst[0].steps_seen[0] - epochs_before, servo_steps_before, servo_steps_after, clock_before,
           clock_after, stale_before, stale_after, status, inst[0].te_last);
  if (inst[0].steps_seen[0] - epochs_before != 1) begin
    inst[0].error($sformatf("domain 0 stepped %0d times, expected once", inst[0].steps_seen[0] - epochs_before));
  end
  if (servo_steps_after != servo_steps_before) inst[0].error("the servo stepped after the APB step");
  if (clock_after[31:16] - clock_before[31:16] != 1) inst[0].error("STEP_STATUS did not count exactly one step");
  if (inst[0].te_last > 100.0 || inst[0].te_last < -100.0) inst[0].error($sformatf("time error %0.2f ns after the step", inst[0].te_last));
  finish(1);
endtask
