// Faulty upstream bridge

atw_gm liar_second;
atw_link liar_link;

// Grandmaster of domain 1 on port 2, on the same time base as the first
function automatic void liar_second_path(real mean_ns);
  liar_second = new("gm_path_b", 64'h00_1B_19_FF_FE_00_00_A1);
  liar_second.osc = gm.osc;
  liar_second.domain_num = 8'd1;
  liar_second.sync_interval_ns = SYNC_NS;
  liar_second.announce_interval_ns = ANNOUNCE_NS;
  liar_second.log_sync = 8'(LOG_SYNC);
  liar_second.log_announce = 8'(LOG_ANNOUNCE);
  liar_second.pdelay_interval_ns = PDELAY_NS;
  liar_second.link_mean_ns = mean_ns;
  liar_second.sync_seq = 16'd5000;
  liar_link = new("link_b");
  liar_link.set_delay(mean_ns, 0.0);
  liar_link.up.to_model = 1;
  liar_second.tx_wire = liar_link.down;
  liar_second.rx_wire = liar_link.up;
  inst[0].rx_wire[2] = liar_link.down;
  inst[0].tx_wire[2] = liar_link.up;
  inst[0].link_up[2] = 1;
endfunction

// Domain 1 slave on port 2, with the intervals of domain 0
task automatic liar_configure_domain1();
  apb_write(0, PORT_REG(2, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'd0, 8'h10, 8'd2});
  apb_write(0, PORT_REG(2, TX_SRC_MAC_HI), 32'h0002);
  apb_write(0, SYNC_INTERVAL(1), SYNC_CYCLES);
  apb_write(0, SYNC_LOG_INTERVAL(1), 32'(8'(LOG_SYNC)));
  apb_write(0, SYNC_RECEIPT_TIMEOUT(1), 3 * SYNC_CYCLES);
  apb_write(0, ANN_INTERVAL(1), ANNOUNCE_CYCLES);
  apb_write(0, ANN_LOG_INTERVAL(1), 32'(8'(LOG_ANNOUNCE)));
  apb_write(0, ANN_RECEIPT_TIMEOUT(1), 3 * ANNOUNCE_CYCLES);
  apb_write(0, PORT_ROLE(1), ROLE_SLAVE << 4);
  apb_write(0, DOM_CFG(1), dom_cfg_value(1, 1));
endtask

// Wait for the servos of domains 0 and 1
task automatic liar_wait_lock(int max_syncs, output bit locked);
  logic [31:0] status[2];
  int waited;
  waited = 0;
  locked = 0;
  while (!locked && waited < max_syncs) begin
    wait_ns(10.0 * SYNC_NS);
    waited += 10;
    apb_read(0, SERVO_STATUS(0), status[0]);
    apb_read(0, SERVO_STATUS(1), status[1]);
    locked = status[0][1:0] == `ATW_SERVO_LOCKED && status[1][1:0] == `ATW_SERVO_LOCKED;
  end
  $display("liar: servo STATUS %h (domain 0) and %h (domain 1) after %0d Syncs", status[0], status[1], waited);
  if (!locked) inst[0].error($sformatf("servos of domains 0 and 1 not locked after %0d Syncs", waited));
endtask

// Difference of the two domains and their time errors, measured every 64 cycles
real liar_diff_max;
real liar_diff_last;
real liar_te_max[2];
int liar_diff_samples;
bit liar_measuring;

task automatic liar_measure();
  forever begin
    real diff;
    real te;
    wait_cycles(0, 64);
    if (!liar_measuring) continue;
    diff = fine_to_ns(inst[0].tod_fine(0) - inst[0].tod_fine(1));
    liar_diff_last = diff;
    if (diff < 0.0) diff = -diff;
    if (diff > liar_diff_max) liar_diff_max = diff;
    for (int d = 0; d < 2; d++) begin
      te = fine_to_ns(inst[0].tod_fine(d) - gm.gm_time(inst[0].edge_ns));
      if (te < 0.0) te = -te;
      if (te > liar_te_max[d]) liar_te_max[d] = te;
    end
    liar_diff_samples++;
  end
endtask

// Cycle in which irq rises
longint liar_irq_cycle;

task automatic liar_watch_irq();
  liar_irq_cycle = -1;
  forever begin
    @(negedge clk[0]);
    if (inst[0].vif.irq === 1'b1 && liar_irq_cycle < 0) liar_irq_cycle = inst[0].cycle;
  end
endtask

task automatic test_liar();
  localparam int CLEAN_SYNCS = 2000;
  localparam int FLAG_LIMIT_SYNCS = 16;
  localparam real LIAR_NS = 100.0;
  bit locked;
  logic [31:0] status;
  logic [31:0] faults;
  logic [31:0] compares;
  logic [31:0] diff;
  logic [31:0] threshold;
  logic [31:0] persist;
  logic [31:0] period;
  longint liar_cycle;
  real flag_syncs;
  int clean_faults;
  int polls;
  start_watchdog(25_000_000);
  hops = 1;
  build_line(1, 100.0);
  liar_second_path(100.0);
  gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
  set_oscillator(gm.osc, 90.0, 100.0);
  set_oscillator(partner.osc, 90.0, 100.0);
  set_oscillator(inst[0].osc, 90.0, 100.0);
  $display("liar: grandmaster %0.2f ppm %0.2f ppm/s, instance %0.2f ppm %0.2f ppm/s", gm.osc.ppm, gm.osc.drift,
           inst[0].osc.ppm, inst[0].osc.drift);
  power_up(1);
  configure(0);
  liar_configure_domain1();

  // Monitor at its reset values, primary 0 and secondary 1
  apb_read(0, R_MON_THRESHOLD, threshold);
  apb_read(0, R_MON_PERSIST, persist);
  apb_read(0, R_MON_PERIOD, period);
  $display("liar: MON_THRESHOLD %0d ns, MON_PERSIST %0d, MON_PERIOD %0d cycles", threshold, persist, period);
  if (threshold != 50 || persist != 8 || period != 9766) inst[0].error("monitor registers not at their reset values");
  apb_write(0, R_MON_PRIMARY, 0);
  apb_write(0, R_MON_SECONDARY, 1);
  apb_write(0, IRQ_ENABLE, 32'h1 << `ATW_IRQ_MON_FAULT);

  gm.run();
  liar_second.run();
  partner.run();
  fork
    liar_measure();
    liar_watch_irq();
  join_none
  liar_wait_lock(300, locked);
  if (!locked) finish(1);

  // Settle, then start the comparison from a clean state
  wait_ns(20.0 * SYNC_NS);
  apb_write(0, R_MON_CFG, 32'h1);
  wait_ns(2.0 * SYNC_NS);
  apb_write(0, R_MON_FAULTS, 0);
  apb_write(0, R_MON_COMPARES, 0);
  apb_write(0, R_MON_STATUS, 32'h1);
  apb_write(0, IRQ_STATUS, 32'hFFFF_FFFF);
  liar_irq_cycle = -1;
  liar_diff_max = 0.0;
  liar_te_max[0] = 0.0;
  liar_te_max[1] = 0.0;
  liar_diff_samples = 0;
  liar_measuring = 1;

  // Clean interval: no fault may be raised
  $display("liar: clean run of %0d Sync intervals", CLEAN_SYNCS);
  polls = 0;
  for (int n = 0; n < CLEAN_SYNCS; n += 100) begin
    wait_ns(100.0 * SYNC_NS);
    apb_read(0, R_MON_STATUS, status);
    apb_read(0, R_MON_DIFF, diff);
    apb_read(0, R_MON_FAULTS, faults);
    apb_read(0, R_MON_COMPARES, compares);
    polls++;
    $display("liar: %0d of %0d clean Sync intervals, %0d comparisons, %0d false alarms so far, FAULT %0b, MON_DIFF %0d ns, run %0d, measured |diff| max %0.2f ns, irq cycle %0d",
             n + 100, CLEAN_SYNCS, compares, faults, status[0], int'(diff), status[31:16], liar_diff_max,
             liar_irq_cycle);
  end
  apb_read(0, R_MON_FAULTS, faults);
  apb_read(0, R_MON_COMPARES, compares);
  apb_read(0, R_MON_STATUS, status);
  clean_faults = faults;
  $display("liar: clean run: %0d comparisons, %0d faults, FAULT %0b, max|diff| %0.2f ns, max|TE| %0.2f / %0.2f ns (domains 0 / 1), %0d samples",
           compares, faults, status[0], liar_diff_max, liar_te_max[0], liar_te_max[1], liar_diff_samples);
  if (faults != 0 || status[0] || liar_irq_cycle >= 0) begin
    inst[0].error($sformatf("false alarm in the clean run: MON_FAULTS %0d, FAULT %0b", faults, status[0]));
  end
  if (compares < CLEAN_SYNCS - 10) inst[0].error($sformatf("only %0d comparisons in %0d Sync intervals", compares, CLEAN_SYNCS));
  if (liar_diff_samples == 0) inst[0].error("no difference samples");

  // Liar on the path of domain 0
  flag_syncs = -1.0;
  liar_cycle = inst[0].cycle;
  gm.set_liar(LIAR_NS);
  $display("liar: upstream bridge adds %0.0f ns to the corrections of domain 0 from cycle %0d", LIAR_NS, liar_cycle);
  for (int n = 0; n < 40 && liar_irq_cycle < 0; n++) wait_ns(SYNC_NS);
  apb_read(0, R_MON_STATUS, status);
  apb_read(0, R_MON_FAULTS, faults);
  apb_read(0, R_MON_DIFF, diff);
  if (liar_irq_cycle < 0) begin
    inst[0].error($sformatf("fault not flagged within 40 Sync intervals, MON_STATUS %h, MON_DIFF %0d ns", status, int'(diff)));
  end else begin
    flag_syncs = real'(liar_irq_cycle - liar_cycle) / real'(SYNC_CYCLES);
    $display("liar: fault flagged %0.2f Sync intervals after the liar started (limit %0d), MON_DIFF %0d ns, measured difference %0.2f ns, MON_STATUS %h, MON_FAULTS %0d",
             flag_syncs, FLAG_LIMIT_SYNCS, int'(diff), liar_diff_last, status, faults);
    if (flag_syncs > real'(FLAG_LIMIT_SYNCS)) inst[0].error($sformatf("fault flagged after %0.2f Sync intervals", flag_syncs));
  end
  if (status[0] !== 1'b1 || status[1] !== 1'b1 || faults != 1) begin
    inst[0].error($sformatf("after the fault MON_STATUS %h and MON_FAULTS %0d, expected FAULT, ACTIVE and one fault", status,
                            faults));
  end
  if (int'(diff) <= 50) inst[0].error($sformatf("MON_DIFF %0d ns does not show the liar", int'(diff)));
  $display("liar: figures: %0d clean Sync intervals with %0d false alarms, fault flagged after %0.2f Sync intervals",
           CLEAN_SYNCS, clean_faults, flag_syncs);
  finish(1);
endtask
