// Port reset that meets a PHY TX sof offered and not yet taken

localparam int PRS_HOLD = 12;
localparam int PRS_SWEEP = 14;
localparam int PRS_FRAME_BYTES = 200;

// One trial: the MAC frame's sof is offered with ready low for PRS_HOLD
// cycles, and PORT_RESET is set delay cycles after the first offer. The
// register is in effect from access cycle 2 and the port units take the
// reset two cycles later.
task automatic prs_trial(int p, int delay, int serial);
  atw_mac_frame f;
  longint offered;
  longint setup;
  longint landing;
  int records;
  int errors_before;
  bit found;
  atw_phy_record r;
  errors_before = inst[0].errors;
  records = inst[0].tx_records[p].size();
  f = inst[0].mac_data_frame(p, PRS_FRAME_BYTES, serial);
  f.may_cut = 1;
  offered = inst[0].tx_hold_cycle[p];
  inst[0].tx_hold_cycles[p] = PRS_HOLD;
  inst[0].tx_hold_beat[p] = 0;
  inst[0].mac_send(p, f);
  for (int n = 0; n < 2000 && inst[0].tx_hold_cycle[p] == offered; n++) rel_after_tick();
  if (inst[0].tx_hold_cycle[p] == offered) begin
    inst[0].error($sformatf("delay %0d: no sof was offered on PHY TX of port %0d", delay, p));
    return;
  end
  offered = inst[0].tx_hold_cycle[p];
  if (delay > 0) rel_after_tick(delay);

  // Queue the write now, so that the next tick drives its setup cycle
  setup = inst[0].cycle + 1;
  landing = setup + 4;
  inst[0].port_reset[p] = 1;
  apb_write(0, PORT_RESET, 32'(1 << p));
  rel_after_tick(8);
  apb_write(0, PORT_RESET, 32'h0);
  inst[0].port_reset[p] = 0;
  wait_mac_idle(0, p, 50_000.0);
  rel_after_tick(300);

  // The offered sof must be taken and its frame cut with an eof beat carrying err
  found = 0;
  for (int k = records; k < inst[0].tx_records[p].size(); k++) begin
    if (!found && inst[0].tx_records[p][k].sof_cycle >= offered) begin
      r = inst[0].tx_records[p][k];
      found = 1;
    end
  end
  if (!found) begin
    $display("port_reset_sof: delay %2d, sof offered from cycle %0d, held to cycle %0d, PORT_RESET set in cycle %0d, port reset from cycle %0d: no frame started",
             delay, offered, offered + PRS_HOLD - 1, setup + 2, landing);
    inst[0].error($sformatf("delay %0d: the sof offered from cycle %0d with the port reset from cycle %0d never started a PHY TX frame",
                            delay, offered, landing));
    return;
  end
  $display("port_reset_sof: delay %2d, sof offered from cycle %0d, held to cycle %0d, PORT_RESET set in cycle %0d, port reset from cycle %0d: sof taken in cycle %0d, eof in cycle %0d, %0d bytes, err %0b%s",
           delay, offered, offered + PRS_HOLD - 1, setup + 2, landing, r.sof_cycle, r.eof_cycle, r.data.size(), r.err,
           (inst[0].errors != errors_before) ? ", stream rule broken" : "");
  if (!r.err) begin
    inst[0].error($sformatf("delay %0d: the frame from the sof offered in cycle %0d ended in cycle %0d without err, though the port reset began in cycle %0d",
                            delay, offered, r.eof_cycle, landing));
  end
endtask

task automatic test_port_reset_sof();
  int p;
  logic [31:0] value;
  p = NP - 1;
  start_watchdog(400_000);
  hops = 1;
  for (int q = 0; q < NP; q++) inst[0].link_up[q] = 1;
  inst[0].keep_records = 1;
  inst[0].tx_ready_held[p] = 1;
  inst[0].tx_stall_pct[p] = 0;
  $display("port_reset_sof: port %0d, %0d-byte MAC frames, ready low for %0d cycles from each sof offered, PORT_RESET written 0 to %0d cycles after the offer",
           p, PRS_FRAME_BYTES, PRS_HOLD, PRS_SWEEP - 1);
  power_up(1);
  apb_expect(0, ID, `ATW_ID_VALUE, "ID");

  for (int delay = 0; delay < PRS_SWEEP; delay++) begin
    prs_trial(p, delay, delay);
    rel_trim_records(8);
  end

  // Frames after the last reset pass intact
  begin
    int checked;
    checked = inst[0].mac_frames_checked[p];
    inst[0].tx_ready_held[p] = 0;
    for (int n = 0; n < 4; n++) inst[0].mac_send(p, inst[0].mac_data_frame(p, PRS_FRAME_BYTES, 100 + n));
    wait_mac_idle(0, p, 100_000.0);
    rel_after_tick(300);
    $display("port_reset_sof: after the sweep %0d of 4 MAC frames intact, %0d frames cut with err in all",
             inst[0].mac_frames_checked[p] - checked, inst[0].tx_err_frames[p]);
    if (inst[0].mac_frames_checked[p] - checked != 4) begin
      inst[0].error($sformatf("%0d of 4 MAC frames after the sweep reached PHY TX intact",
                              inst[0].mac_frames_checked[p] - checked));
    end
  end
  apb_read(0, PORT_TX(p, 'h48), value);
  $display("port_reset_sof: HEADLESS_DROP of port %0d reads %0d", p, value);
  finish(1);
endtask
