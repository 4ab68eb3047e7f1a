// Servo corner cases at the top level

localparam int CORNER_HOLDOVER_SYNCS = 20;
localparam int CORNER_RELOCK_SYNCS = 300;
localparam int CORNER_TE_SYNCS = 100;
localparam int CORNER_STEP_TE_SYNCS = 50;
localparam int CORNER_STEP_THRESHOLD_NS = 1000;
localparam real CORNER_FREQ_STEP_PPM = 90.0;

// One instance locked to a grandmaster on the PTP timescale, without drift
task automatic corner_setup(real gm_ppm);
  bit locked;
  bit domains[ND];
  int waited;
  robust_reset_counts();
  build_line(1, 100.0);
  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  gm.osc.set_freq_ppm(gm_ppm);
  set_oscillator(inst[0].osc, 40.0, 0.0);
  partner.osc.set_freq_ppm(10.0);
  inst[0].steps_allowed[0] = 100;
  robust_gm[0] = gm;
  power_up(1);
  configure(0);
  robust_rx_cfg.enable[0] = 1;
  robust_rx_cfg.domain_num[0] = 0;
  robust_watch(1);
  gm.run();
  partner.run();
  foreach (domains[d]) domains[d] = (d == 0);
  robust_wait_lock(1, domains, 300, locked, waited);
  if (!locked) finish(1);
  wait_ns(20.0 * SYNC_NS);
  inst[0].steps_allowed[0] = inst[0].steps_seen[0];
endtask

function automatic int corner_signed(logic [31:0] value);
  return int'(signed'(value));
endfunction

// The grandmaster disappears and comes back
task automatic test_holdover();
  logic [31:0] status;
  logic [31:0] slave;
  logic [31:0] irq_status;
  logic [31:0] adjust_before;
  logic [31:0] adjust_holdover;
  logic [31:0] adjust_late;
  logic [31:0] clock_adjust;
  logic [31:0] steps_before;
  logic [31:0] steps_after;
  real te_loss;
  real te_return;
  bit locked;
  bit domains[ND];
  int waited;

  start_watchdog(8_000_000);
  corner_setup(-30.0);
  apb_write(0, IRQ_ENABLE, 32'h2);
  apb_write(0, IRQ_STATUS, 32'hFFFF_FFFF);
  apb_read(0, SERVO_STEPS(0), steps_before);
  apb_read(0, SERVO_REG(0, 'h24), adjust_before);

  // Grandmaster gone for longer than the receipt timeout
  $display("holdover: grandmaster stops at %0.1f us, time error %0.2f ns", now_ns() / 1000.0,
           inst[0].te_last);
  gm.enabled = 0;
  wait_ns(5.0 * SYNC_NS);
  te_loss = inst[0].te_last;
  apb_read(0, SERVO_STATUS(0), status);
  apb_read(0, SYNC_SLAVE_PORT(0), slave);
  apb_read(0, IRQ_STATUS, irq_status);
  apb_read(0, SERVO_REG(0, 'h24), adjust_holdover);
  apb_read(0, ADJ(0), clock_adjust);
  $display("holdover: STATUS %h, SLAVE_PORT %h, IRQ_STATUS %h, irq %b, FREQ_ADJ %0d before and %0d in holdover, ADJ %0d",
           status, slave, irq_status, inst[0].vif.irq, corner_signed(adjust_before),
           corner_signed(adjust_holdover), corner_signed(clock_adjust));
  if (status[1:0] != `ATW_SERVO_HOLDOVER) inst[0].error($sformatf("servo state %0d, holdover expected", status[1:0]));
  if (status[4] !== 1'b1) inst[0].error("servo STATUS does not show PTSF-lossSync");
  if (status[6] !== 1'b0) inst[0].error("servo STATUS shows PTSF-syncUncertain, which no Announce carried");
  if (slave[9] !== 1'b1) inst[0].error("SLAVE_PORT does not show PTSF-lossSync");
  if (irq_status[1] !== 1'b1) inst[0].error("IRQ_STATUS bit 1 not set on PTSF-lossSync");
  if (inst[0].vif.irq !== 1'b1) inst[0].error("irq not raised with IRQ_ENABLE bit 1");
  if (clock_adjust != adjust_holdover) inst[0].error("clock ADJ differs from the servo FREQ_ADJ in holdover");

  // The last frequency stays in force
  wait_ns(real'(CORNER_HOLDOVER_SYNCS) * SYNC_NS);
  apb_read(0, SERVO_REG(0, 'h24), adjust_late);
  apb_read(0, ADJ(0), clock_adjust);
  apb_read(0, SERVO_STATUS(0), status);
  te_return = inst[0].te_last;
  $display("holdover: after %0d intervals STATUS %h, FREQ_ADJ %0d, ADJ %0d, time error %0.2f ns (%0.2f ns at loss)",
           CORNER_HOLDOVER_SYNCS, status, corner_signed(adjust_late), corner_signed(clock_adjust), te_return,
           te_loss);
  if (adjust_late != adjust_holdover || clock_adjust != adjust_holdover) begin
    inst[0].error("frequency adjust changed in holdover");
  end
  if (status[1:0] != `ATW_SERVO_HOLDOVER) inst[0].error("servo left holdover without a grandmaster");
  if (robust_abs(te_return) >= real'(CORNER_STEP_THRESHOLD_NS)) begin
    inst[0].error("time error at the return is above the step threshold, the case is not set up");
  end

  // Grandmaster back: acquire again without a step
  gm.enabled = 1;
  foreach (domains[d]) domains[d] = (d == 0);
  robust_wait_lock(1, domains, CORNER_RELOCK_SYNCS, locked, waited);
  apb_read(0, SERVO_STEPS(0), steps_after);
  apb_read(0, SERVO_STATUS(0), status);
  $display("holdover: locked again after %0d Syncs, STATUS %h, servo steps %0d before and %0d after",
           waited, status, steps_before, steps_after);
  if (steps_after != steps_before) inst[0].error("the servo stepped on the return of the grandmaster");
  if (status[4] !== 1'b0) inst[0].error("PTSF-lossSync still set after the return");
  inst[0].start_te(15.0);
  wait_ns(real'(CORNER_TE_SYNCS) * SYNC_NS);
  $display("holdover: max|TE| %0.2f ns over %0d samples after the return (limit 15 ns)", inst[0].te_max,
           inst[0].te_samples);
  if (inst[0].te_samples == 0) inst[0].error("no time error samples");
  finish(1);
endtask

// Grandmaster frequency step of +90 ppm while locked, with the outlier gate on
task automatic test_freq_step();
  logic [31:0] adjust_before;
  logic [31:0] adjust_after;
  logic [31:0] rejected;
  logic [31:0] status;
  real expected;
  real moved;
  bit locked;
  bit domains[ND];
  int waited;
  bit unusable_seen;

  start_watchdog(8_000_000);
  corner_setup(-40.0);
  robust_servo_filter(0, 0, 3, 100);
  foreach (domains[d]) domains[d] = (d == 0);
  robust_wait_lock(1, domains, 100, locked, waited);
  wait_ns(20.0 * SYNC_NS);
  apb_read(0, SERVO_REG(0, 'h24), adjust_before);
  apb_write(0, SERVO_REJECTED(0), 0);

  // Step the grandmaster and watch for the gate tripping
  $display("freq_step: grandmaster from %0.2f to %0.2f ppm", gm.osc.ppm, gm.osc.ppm + CORNER_FREQ_STEP_PPM);
  c_event_gm_step_locked: cover (locked);
  gm.osc.set_freq_ppm(gm.osc.ppm + CORNER_FREQ_STEP_PPM);
  unusable_seen = 0;
  for (int n = 0; n < 20; n++) begin
    wait_ns(SYNC_NS);
    apb_read(0, SERVO_STATUS(0), status);
    if (status[5]) unusable_seen = 1;
  end
  robust_wait_lock(1, domains, CORNER_RELOCK_SYNCS, locked, waited);
  wait_ns(20.0 * SYNC_NS);
  apb_read(0, SERVO_REG(0, 'h24), adjust_after);
  apb_read(0, SERVO_REJECTED(0), rejected);

  // The adjust must take up the step, 90 ppm of 12.5 ns in 2^-32 ns per cycle
  expected = CORNER_FREQ_STEP_PPM * 1.0e-6 * 12.5 * 4294967296.0;
  moved = real'(corner_signed(adjust_after) - corner_signed(adjust_before));
  $display("freq_step: FREQ_ADJ moved by %0.0f, expected %0.0f; REJECTED %0d, PTSF-unusable seen %0b, locked again after %0d Syncs",
           moved, expected, rejected, unusable_seen, waited);
  if (robust_abs(moved - expected) > 0.05 * expected) inst[0].error("frequency adjust did not take up the step");
  inst[0].start_te(15.0);
  wait_ns(real'(CORNER_STEP_TE_SYNCS) * SYNC_NS);
  $display("freq_step: max|TE| %0.2f ns over %0d Syncs (%0d samples) after the re-lock (limit 15 ns)", inst[0].te_max,
           CORNER_STEP_TE_SYNCS, inst[0].te_samples);
  if (inst[0].te_samples == 0) inst[0].error("no time error samples");
  finish(1);
endtask

// Follow_Ups that arrive after the next Sync
task automatic test_fu_late();
  logic [31:0] no_match_before;
  logic [31:0] no_match_after;
  logic [31:0] samples_before;
  logic [31:0] samples_after;
  int late;
  int smp_before;

  start_watchdog(6_000_000);
  corner_setup(25.0);
  inst[0].start_te(15.0);
  apb_read(0, SYNC_FU_NO_MATCH(0), no_match_before);
  apb_read(0, SERVO_SAMPLES(0), samples_before);
  smp_before = robust_smp_checked[0];
  late = 5;
  for (int n = 0; n < late; n++) begin
    gm.inject(FAULT_FU_LATE, 1);
    wait_ns(10.0 * SYNC_NS);
  end
  wait_ns(5.0 * SYNC_NS);
  apb_read(0, SYNC_FU_NO_MATCH(0), no_match_after);
  apb_read(0, SERVO_SAMPLES(0), samples_after);
  $display("fu_late: %0d late Follow_Ups, FU_NO_MATCH moved by %0d, servo samples %0d (%0d checked by the monitor)",
           late, no_match_after - no_match_before, samples_after - samples_before,
           robust_smp_checked[0] - smp_before);
  $display("fu_late: max|TE| %0.2f ns over %0d samples (limit 15 ns), relayed Follow_Ups checked %0d",
           inst[0].te_max, inst[0].te_samples, inst[0].relay_checked);
  if (no_match_after - no_match_before != late) begin
    inst[0].error($sformatf("FU_NO_MATCH moved by %0d, expected %0d", no_match_after - no_match_before, late));
  end
  if (robust_smp_checked[0] == smp_before) inst[0].error("no servo sample checked");
  finish(1);
endtask
