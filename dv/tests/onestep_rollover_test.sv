// Grandmaster one-step Sync released next to a second boundary

// Make instance 0 grandmaster of domain d with port 1 as its master port
task automatic onestep_grandmaster(int d);
  apb_write(0, SYNC_INTERVAL(d), SYNC_CYCLES);
  apb_write(0, SYNC_LOG_INTERVAL(d), 32'(8'(LOG_SYNC)));
  apb_write(0, SYNC_RECEIPT_TIMEOUT(d), 3 * SYNC_CYCLES);
  apb_write(0, ANN_INTERVAL(d), ANNOUNCE_CYCLES);
  apb_write(0, ANN_LOG_INTERVAL(d), 32'(8'(LOG_ANNOUNCE)));
  apb_write(0, ANN_RECEIPT_TIMEOUT(d), 3 * ANNOUNCE_CYCLES);
  apb_write(0, PORT_ROLE(d), ROLE_MASTER << 2);
  apb_write(0, DOM_CFG(d), dom_cfg_value(1, d));
  apb_write(0, BMCA_CFG(d), 32'h1);
  onestep_gm[0][d] = 1;
endtask

// Step domain d by an exact signed offset
task automatic onestep_step(int d, atw_fine_t offset);
  atw_offset_t value;
  value = atw_fine_to_offset(offset);
  apb_write(0, SET_FRAC(d), value.frac);
  apb_write(0, SET_NS(d), 32'(value.ns));
  apb_write(0, SET_SEC_LO(d), value.sec[31:0]);
  apb_write(0, SET_SEC_HI(d), 32'(value.sec[47:32]));
  apb_write(0, CMD(d), CMD_STEP);
endtask

task automatic test_onestep_rollover();
  localparam int P = 1;
  localparam int ROUNDS = 18;
  localparam atw_ivl_t TX_LATENCY = 40 <<< 16;
  int before_boundary;
  int after_boundary;
  int carried_in_edit;
  int seen;
  start_watchdog(3_000_000);
  hops = 1;
  onestep_clear_counts();
  build_line(1, 100.0);
  gm.enabled = 0;
  inst[0].master_port[P] = 0;
  inst[0].steps_allowed[0] = 1000;
  set_oscillator(inst[0].osc, 50.0, 0.0);
  power_up(1);
  configure(0);

  // Latency large enough that the departure can cross the boundary that tod has not
  inst[0].tx_lat[P] = TX_LATENCY;
  apb_write(0, PORT_REG(P, TX_LAT_1G), 32'(TX_LATENCY));
  onestep_configure(0, P, 1, 1, 0);
  fork
    onestep_monitor(0);
    onestep_signal(partner, ANNOUNCE_NS, 1);
  join_none
  partner.run();
  wait_capable(P, PDELAY_NS / 2.0, "onestep_rollover");

  // Grandmaster of domain 0 just below the seconds carry into bit 32
  apb_write(0, SET_FRAC(0), 0);
  apb_write(0, SET_NS(0), 999_000_000);
  apb_write(0, SET_SEC_LO(0), 32'hFFFF_FFF8);
  apb_write(0, SET_SEC_HI(0), 0);
  apb_write(0, CMD(0), CMD_LOAD);
  onestep_grandmaster(0);
  onestep_strict = 1;

  // Each round steps the clock so that the next Sync leaves k cycles from a boundary
  before_boundary = 0;
  after_boundary = 0;
  carried_in_edit = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    longint sync_cycle;
    longint now_cycle;
    atw_fine_t now_tod;
    atw_fine_t predicted;
    atw_fine_t boundary;
    atw_fine_t target;
    atw_fine_t distance;
    atw_fine_t sof_distance;
    int k;

    // Wait for a Sync, then predict the next from the interval
    seen = onestep_syncs[0] + onestep_twostep_syncs[0];
    while (onestep_syncs[0] + onestep_twostep_syncs[0] == seen) wait_cycles(0, 1);
    sync_cycle = onestep_last_sync_cycle[0];
    wait_cycles(0, 200);
    #1;
    now_cycle = inst[0].cycle;
    now_tod = inst[0].tod_fine(0);
    predicted = now_tod + atw_fine_t'(sync_cycle + SYNC_CYCLES - now_cycle) * CYCLE_FINE +
                atw_ivl_to_fine(TX_LATENCY) + 8 * PHASE_FINE;
    k = (round % 9) - 4;
    boundary = (atw_floor_div(predicted, ATW_FINE_PER_SEC) + 1) * ATW_FINE_PER_SEC;
    target = boundary + atw_fine_t'(k) * CYCLE_FINE;
    onestep_step(0, target - predicted);

    // Check where the Sync left against the boundary
    seen = onestep_syncs[0] + onestep_twostep_syncs[0];
    while (onestep_syncs[0] + onestep_twostep_syncs[0] == seen) wait_cycles(0, 1);
    distance = onestep_last_departure[0] - boundary;
    sof_distance = onestep_last_sof_tod[0] - boundary;
    $display("onestep_rollover: round %0d, Sync sof %0d cycles after the prediction, departure %0.3f ns from the boundary, tod at sof %0.3f ns",
             round, onestep_last_sync_cycle[0] - (sync_cycle + SYNC_CYCLES), fine_to_ns(distance),
             fine_to_ns(sof_distance));
    if (distance < 0 && distance > -8 * CYCLE_FINE) before_boundary++;
    if (distance >= 0 && distance < 8 * CYCLE_FINE) after_boundary++;
    if (distance >= 0 && distance < 8 * CYCLE_FINE && sof_distance < 0) carried_in_edit++;
    c_event_onestep_rollover: cover (distance >= 0 && distance < 8 * CYCLE_FINE && sof_distance < 0);
  end

  // Coverage of both sides and of a carry inside the edit
  onestep_show_oper(0, 0);
  $display("onestep_rollover: %0d departures before the boundary, %0d after, %0d of them with tod still before it; one-step Syncs checked %0d, failed %0d",
           before_boundary, after_boundary, carried_in_edit, onestep_sync_checked[0], onestep_sync_failed[0]);
  if (before_boundary < 4 || after_boundary < 4 || carried_in_edit < 2) begin
    inst[0].error("the Syncs did not fall on both sides of the boundary within 8 cycles");
  end
  if (onestep_sync_checked[0] < ROUNDS) inst[0].error($sformatf("only %0d one-step Syncs checked", onestep_sync_checked[0]));
  finish(1);
endtask
