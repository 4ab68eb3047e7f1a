// Core reset just after a PHY TX sof

localparam int TCR_PD_CYCLES = 10000;

// Configure instance 0 with short peer delay intervals. Keep the engine off
// until they are written, because a write of PD_INTERVAL sends a request that
// abandons an exchange in flight, and the model may already have seen its end.
task automatic tcr_configure();
  int sent[2];
  longint disabled;
  for (int p = 0; p < 2; p++) sent[p] = inst[0].pd_req_sent[p];
  apb_write(0, PD_CFG, 0);
  disabled = inst[0].cycle - inst[0].release_cycle;
  configure(0);
  apb_write(0, PD_TIMEOUT, TCR_PD_CYCLES / 2);
  apb_write(0, PD_INTERVAL, TCR_PD_CYCLES);

  // Check that no Pdelay_Req left before ENABLE is set again. ENABLE was
  // cleared before CLOCK_ID was written, so no request was ever due.
  for (int p = 0; p < 2; p++) begin
    if (inst[0].pd_req_sent[p] != sent[p]) begin
      inst[0].error($sformatf("port %0d sent %0d Pdelay_Req while PD_CFG.ENABLE was clear (written 0 %0d cycles after the reset ended, before CLOCK_ID), the last seq %0d with its sof %0d cycles after the reset ended",
                              p, inst[0].pd_req_sent[p] - sent[p], disabled, inst[0].pd_req_seq[p],
                              inst[0].pd_req_sof[p] - inst[0].release_cycle));
    end
  end
  apb_write(0, PD_CFG, 1);

  // Forget what the model took while the engine was off. The engine drops
  // Pdelay messages while ENABLE is clear, and the request of this write
  // abandons an exchange that is still open.
  inst[0].clear_pdelay();
  $display("tsu_core_reset: peer delay enabled %0d cycles after the reset ended",
           inst[0].cycle - inst[0].release_cycle);
endtask

// Let every MAC frame of instance 0 that a reset may cut go without an error
function automatic void tcr_may_cut();
  for (int p = 0; p < 2; p++) begin
    foreach (inst[0].mac_expect[p][k]) inst[0].mac_expect[p][k].may_cut = 1;
    foreach (inst[0].mac_queue[p][k]) inst[0].mac_queue[p][k].may_cut = 1;
    if (inst[0].mac_active[p] != null) inst[0].mac_active[p].may_cut = 1;
  end
endfunction

// Wait until relayed Syncs and peer delay exchanges of both ports have been
// checked against the models since the reset
task automatic tcr_recovered(string when);
  logic [31:0] status[2];
  int relay_start;
  int gm_start;
  int partner_start;
  longint start;
  relay_start = inst[0].relay_checked;
  gm_start = gm.pd_checked;
  partner_start = partner.pd_checked;
  start = inst[0].cycle;
  while (inst[0].cycle - start < 400_000 &&
         (inst[0].relay_checked - relay_start < 2 || gm.pd_checked - gm_start < 2 ||
          partner.pd_checked - partner_start < 2 || inst[0].pd_hist[0].size() < 4 ||
          inst[0].pd_hist[1].size() < 4)) begin
    wait_cycles(0, 2000);
  end
  apb_read(0, PD_STATUS(0), status[0]);
  apb_read(0, PD_STATUS(1), status[1]);
  $display("tsu_core_reset: %s, after %0d cycles: relayed Follow_Ups checked +%0d, responder exchanges checked +%0d/+%0d, PD_STATUS %h %h",
           when, inst[0].cycle - start, inst[0].relay_checked - relay_start, gm.pd_checked - gm_start,
           partner.pd_checked - partner_start, status[0], status[1]);
  if (inst[0].relay_checked - relay_start < 2) begin
    inst[0].error($sformatf("%s: %0d relayed Follow_Ups checked after the reset", when,
                            inst[0].relay_checked - relay_start));
  end
  if (gm.pd_checked - gm_start < 2 || partner.pd_checked - partner_start < 2) begin
    inst[0].error($sformatf("%s: the responder answered %0d and %0d exchanges completely after the reset", when,
                            gm.pd_checked - gm_start, partner.pd_checked - partner_start));
  end

  // Read the results between exchanges, once both ports have published one and its ratio
  begin
    longint states[2];
    longint wait_start;
    for (int p = 0; p < 2; p++) states[p] = inst[0].pd_states[p];
    wait_start = inst[0].cycle;
    while ((inst[0].pd_states[0] == states[0] || inst[0].pd_states[1] == states[1]) &&
           inst[0].cycle - wait_start < 3 * TCR_PD_CYCLES) begin
      wait_cycles(0, 100);
    end
    wait_cycles(0, 2000);
  end
  for (int p = 0; p < 2; p++) check_pdelay_registers(0, p);
endtask

task automatic test_tsu_core_reset();
  int cases;
  start_watchdog(20_000_000);
  hops = 1;
  build_line(1, 100.0);
  gm.osc.set_freq_ppm(25.0);
  partner.osc.set_freq_ppm(-35.0);
  set_oscillator(inst[0].osc, 50.0, 0.0);
  power_up(1);
  tcr_configure();
  gm.run();
  partner.run();
  start_line_traffic(1, 1.0e12);
  tcr_recovered("before the first reset");

  // Reset from 1 to 6 cycles after the sof edge, for 2 to 5 cycles, on ports 0 and 1 in turn
  cases = 0;
  for (int offset = 1; offset <= 6; offset++) begin
    for (int length = 2; length <= 5; length++) begin
      int p;
      longint sof;
      p = (offset + length) % 2;

      // Wait for a sof that the PHY TX adapter takes at the next rising edge
      tcr_may_cut();
      sof = -1;
      while (sof < 0) begin
        rel_after_tick();
        if (inst[0].tx_in_frame[p] && inst[0].tx_sof_cycle[p] == inst[0].cycle) sof = inst[0].cycle;
      end
      rel_after_tick(offset);
      tcr_may_cut();
      inst[0].set_reset(0);
      inst[0].mac_queue[0].delete();
      inst[0].mac_queue[1].delete();
      rel_after_tick(length);
      inst[0].set_reset(1);
      tcr_may_cut();
      $display("tsu_core_reset: port %0d sof at cycle %0d, rst_n low from cycle %0d for %0d cycles",
               p, sof, sof + offset, length);
      wait_cycles(0, 20);
      tcr_configure();
      tcr_recovered($sformatf("reset %0d cycles after the sof for %0d cycles", offset, length));
      cases++;
    end
  end
  $display("tsu_core_reset: %0d core resets after a PHY TX sof", cases);
  finish(1);
endtask
