// Upstream neighbour restarting its Sync sequenceId

task automatic test_neighbour_restart();
  logic [31:0] last_seq;
  logic [31:0] samples_before;
  logic [31:0] samples_after;
  logic [31:0] timeouts;
  logic [31:0] stale;
  int syncs_sent;
  int relayed_before;
  real restart_ns;
  real limit_ns;
  real accept_ns;
  start_watchdog(5_000_000);
  hops = 1;
  build_line(1, 100.0);
  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  gm.osc.set_freq_ppm(25.0);
  set_oscillator(inst[0].osc, 50.0, 0.0);
  inst[0].steps_allowed[0] = 100;

  // Start the neighbour's counter high, so 0 is older in 16-bit order
  gm.sync_seq = 16'd20000;
  power_up(1);
  configure(0);
  gm.run();
  partner.run();
  wait_ns(30.0 * SYNC_NS);
  apb_read(0, SYNC_REG(0, 'h48), last_seq);
  $display("neighbour_restart: LAST_SEQ %h, neighbour at %0d", last_seq, gm.sync_seq);
  if (!last_seq[16] || last_seq[15:0] < 16'd20000) inst[0].error($sformatf("LAST_SEQ %h before the restart", last_seq));

  // Restart at sequenceId 0 right after a Follow_Up has gone
  syncs_sent = gm.syncs_sent;
  while (gm.syncs_sent == syncs_sent) wait_ns(200.0);
  wait_ns(gm.follow_up_gap_ns + 1000.0);
  gm.sync_seq = 16'hFFFF;
  inst[0].last_seq_valid[8'd0] = 0;
  restart_ns = now_ns();
  limit_ns = 3.0 * real'(SYNC_CYCLES) * inst[0].period_ns + 2.0 * SYNC_NS;
  $display("neighbour_restart: restart at %0.1f us, limit %0.1f us", restart_ns / 1000.0, limit_ns / 1000.0);

  // Poll the accepted sequenceId until the new counter shows
  accept_ns = -1.0;
  while (now_ns() - restart_ns < 3.0 * limit_ns) begin
    apb_read(0, SYNC_REG(0, 'h48), last_seq);
    if (last_seq[16] && last_seq[15:0] < 16'd1000) begin
      accept_ns = now_ns();
      break;
    end
    wait_ns(2000.0);
  end
  apb_read(0, SYNC_RECEIPT_TIMEOUTS(0), timeouts);
  apb_read(0, SYNC_DISCARD_STALE(0), stale);
  if (accept_ns < 0.0) begin
    inst[0].error($sformatf("no Sync accepted within %0.1f us of the restart (LAST_SEQ %h)",
                            3.0 * limit_ns / 1000.0, last_seq));
  end else begin
    $display("neighbour_restart: seq %0d accepted %0.1f us after the restart (limit %0.1f us), receipt timeouts %0d, stale discards %0d",
             last_seq[15:0], (accept_ns - restart_ns) / 1000.0, limit_ns / 1000.0, timeouts, stale);
    if (accept_ns - restart_ns > limit_ns) inst[0].error("restarted neighbour accepted too late");
  end

  // Check that samples and relayed Follow_Ups resume
  apb_read(0, SERVO_SAMPLES(0), samples_before);
  relayed_before = partner.follow_ups_seen;
  wait_ns(20.0 * SYNC_NS);
  apb_read(0, SERVO_SAMPLES(0), samples_after);
  $display("neighbour_restart: %0d servo samples and %0d relayed Follow_Ups in 20 intervals",
           samples_after - samples_before, partner.follow_ups_seen - relayed_before);
  if (samples_after - samples_before < 15) inst[0].error("servo samples did not resume");
  if (partner.follow_ups_seen - relayed_before < 15) inst[0].error("relayed Follow_Ups did not resume");
  finish(1);
endtask
