// Two-step egress records of frames cut by a port reset

localparam int ECM_PORT = 1;

int ecm_interval;

int ecm_tx_seen;
int ecm_rfu_checked;
int ecm_rfu_wrong;
int ecm_cuts;
int ecm_covered[2][2][64];
atw_fine_t ecm_resp_t3[string];

function automatic string ecm_key(logic [15:0] seq, logic [79:0] req_id);
  return $sformatf("%0d/%h", seq, req_id);
endfunction

// Check every Pdelay_Resp_Follow_Up of the master port against the egress
// time of a Pdelay_Resp that left whole, and forget the cut ones
function automatic void ecm_scan_tx();
  while (ecm_tx_seen < inst[0].tx_records[ECM_PORT].size()) begin
    atw_phy_record r;
    atw_msg_t msg;
    string key;
    atw_fine_t carried;
    r = inst[0].tx_records[ECM_PORT][ecm_tx_seen];
    ecm_tx_seen++;
    if (r.err || inst[0].frame_type(r.data) < 0) continue;
    msg = inst[0].frame_msg(r.data);
    key = ecm_key(msg.seq, msg.req_id);
    case (msg.msg_type)
      `ATW_MSG_PDELAY_RESP: ecm_resp_t3[key] = inst[0].egress_ts(ECM_PORT, r.sof_cycle, r.phase);
      `ATW_MSG_PDELAY_RFU: begin
        carried = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(atw_ivl_t'(msg.corr));
        ecm_rfu_checked++;
        if (!ecm_resp_t3.exists(key)) begin
          ecm_rfu_wrong++;
          inst[0].error($sformatf("Pdelay_Resp_Follow_Up seq %0d carries %0.3f ns, but its Pdelay_Resp did not leave whole",
                                  msg.seq, fine_to_ns(carried)));
        end else if (carried != ecm_resp_t3[key]) begin
          ecm_rfu_wrong++;
          inst[0].error($sformatf("Pdelay_Resp_Follow_Up seq %0d carries %0.3f ns, its Pdelay_Resp left at %0.3f ns",
                                  msg.seq, fine_to_ns(carried), fine_to_ns(ecm_resp_t3[key])));
        end
        ecm_resp_t3.delete(key);
      end
      default: ;
    endcase
  end
endfunction

// Frames built from TX line 0 (Pdelay_Resp) and 1 (Sync) on the master port
task automatic ecm_sent(output logic [31:0] count[2]);
  apb_read(0, PORT_TX(ECM_PORT, 'h20), count[0]);
  apb_read(0, PORT_TX(ECM_PORT, 'h24), count[1]);
endtask

// One cut: after the trigger frame, take the next local sof on the port and
// drop the link once beats beats of that frame have been accepted
task automatic ecm_trial(int kind, int beats, bit speed);
  longint eof_cycle;
  atw_msg_t msg;
  bit found;
  logic [31:0] sent_before[2];
  logic [31:0] sent_after[2];
  int accepted;
  bit in_frame;
  bit cut;
  longint sof_cycle;
  int relay_before;
  int checked_before;
  atw_phy_record r;
  string what;
  what = $sformatf("%s at %s, cut after %0d beats", (kind == 0) ? "Pdelay_Resp" : "Sync", speed ? "1 Gb/s" : "100 Mb/s",
                   beats);
  ecm_sent(sent_before);
  relay_before = inst[0].relay_checked;
  checked_before = partner.pd_checked;
  rel_wait_rx((kind == 0) ? ECM_PORT : 0, (kind == 0) ? `ATW_MSG_PDELAY_REQ : `ATW_MSG_SYNC, 20 * ecm_interval,
              eof_cycle, msg, found);
  if (!found) begin
    inst[0].error($sformatf("%s: no trigger frame", what));
    return;
  end

  // Count the accepted beats of the next frame and drop the link at the chosen one
  accepted = 0;
  sof_cycle = -1;
  in_frame = 0;
  cut = 0;
  for (int n = 0; n < 3000 && !cut; n++) begin
    rel_after_tick();
    if (inst[0].vif.phy_tx_valid[ECM_PORT] === 1'b1 && inst[0].vif.phy_tx_ready[ECM_PORT] === 1'b1) begin
      if (inst[0].vif.phy_tx_sof[ECM_PORT] === 1'b1 && !in_frame) begin
        in_frame = 1;
        sof_cycle = inst[0].cycle;
      end
      if (in_frame) accepted++;
      if (in_frame && inst[0].vif.phy_tx_eof[ECM_PORT] === 1'b1) break;
      if (in_frame && accepted == beats) begin
        inst[0].link_up[ECM_PORT] = 0;
        cut = 1;
      end
    end
  end
  if (!cut) begin
    $display("egress_commit: %s, the frame ended before the cut", what);
    return;
  end
  rel_after_tick(3);
  inst[0].link_up[ECM_PORT] = 1;
  ecm_cuts++;
  rel_after_tick(4);

  // Name the cut frame from its bytes, or from the one frame built for it
  ecm_sent(sent_after);
  foreach (inst[0].tx_records[ECM_PORT][k]) begin
    int type_seen;
    r = inst[0].tx_records[ECM_PORT][k];
    if (r.sof_cycle != sof_cycle) continue;
    type_seen = (r.data.size() > 14) ? int'(r.data[14][3:0]) : -1;
    // A reset that meets the last beats lets the frame leave whole, which
    // reaches that position too, and then its follow-up is due
    if (!r.err) begin
      $display("egress_commit: %s, the reset met the frame's end and it left whole", what);
      if (type_seen == ((kind == 0) ? `ATW_MSG_PDELAY_RESP : `ATW_MSG_SYNC)) ecm_covered[kind][speed][beats]++;
    end else if (type_seen == ((kind == 0) ? `ATW_MSG_PDELAY_RESP : `ATW_MSG_SYNC) ||
               (type_seen < 0 && sent_after[kind] - sent_before[kind] == 1 && sent_after[1 - kind] == sent_before[1 - kind])) begin
      ecm_covered[kind][speed][beats]++;
    end
  end

  // The engine's wait ends by its timeout and the next exchange is normal
  for (int n = 0; n < 40; n++) begin
    wait_cycles(0, ecm_interval / 2);
    ecm_scan_tx();
    if (kind == 0 && partner.pd_checked > checked_before) break;
    if (kind == 1 && inst[0].relay_checked > relay_before) break;
  end
  if (kind == 0 && partner.pd_checked == checked_before) begin
    inst[0].error($sformatf("%s: the partner completed %0d exchanges with the responder afterwards", what,
                            partner.pd_checked - checked_before));
  end
  if (kind == 1 && inst[0].relay_checked == relay_before) begin
    inst[0].error($sformatf("%s: no relayed Follow_Up checked afterwards", what));
  end
  ecm_scan_tx();
  rel_trim_records(32);
  ecm_tx_seen = inst[0].tx_records[ECM_PORT].size();
endtask

task automatic test_egress_commit();
  int missing;
  logic [31:0] lost;
  start_watchdog(3_000_000);
  hops = 1;
  ecm_tx_seen = 0;
  ecm_rfu_checked = 0;
  ecm_rfu_wrong = 0;
  ecm_cuts = 0;
  foreach (ecm_covered[k, s, b]) ecm_covered[k][s][b] = 0;
  build_line(1, 100.0);
  gm.sync_interval_ns = 960.0 * 12.5;
  partner.pdelay_interval_ns = 960.0 * 12.5;
  gm.follow_up_gap_ns = 2000.0;
  partner.pd_tolerance_ns = 5.0;
  gm.announce_interval_ns = 1.0e9;
  set_oscillator(inst[0].osc, 50.0, 0.0);
  inst[0].keep_records = 1;
  power_up(1);
  configure(0);
  gm.run();
  partner.run();

  // Short intervals, longer at 100 Mb/s where the frames of one interval take longer
  for (int speed = 1; speed >= 0; speed--) begin
    ecm_interval = speed ? 960 : 4000;
    apb_write(0, SYNC_INTERVAL(0), ecm_interval);
    apb_write(0, PD_INTERVAL, ecm_interval);
    // Keep each exchange open until shortly before the next request. The
    // model closes an exchange only at the port's next Pdelay_Req, and a
    // grandmaster that answers behind its own Sync ends an exchange more than
    // half an interval after the request at 1 Gb/s.
    apb_write(0, PD_TIMEOUT, ecm_interval - ecm_interval / 8);
    gm.sync_interval_ns = real'(ecm_interval) * 12.5;
    partner.pdelay_interval_ns = real'(ecm_interval) * 12.5;
    inst[0].speed_1g[ECM_PORT] = speed;
    link[ECM_PORT].set_speed(speed);
    wait_ns(20.0 * real'(ecm_interval) * 12.5);
    ecm_scan_tx();
    for (int kind = 0; kind < 2; kind++) begin
      int length;
      length = (kind == 0) ? 36 : 32;
      for (int beats = 1; beats < length; beats++) begin
        for (int attempt = 0; attempt < 5 && ecm_covered[kind][speed][beats] == 0; attempt++) begin
          ecm_trial(kind, beats, speed);
        end
      end
    end
    $display("egress_commit: %s done, %0d cuts, %0d Pdelay_Resp_Follow_Ups and %0d relayed Follow_Ups checked (%0d failed)",
             speed ? "1 Gb/s" : "100 Mb/s", ecm_cuts, ecm_rfu_checked, inst[0].relay_checked, inst[0].relay_failed);

    // The slave port's results, which every relayed correction uses, against the model
    check_pdelay_registers(0, 0);

    // Check that no exchange of the slave port timed out, as the model has none
    apb_read(0, PD_PORT(0, 'h1C), lost);
    $display("egress_commit: %s, port 0 LOST %0d", speed ? "1 Gb/s" : "100 Mb/s", lost);
    if (lost != 0) inst[0].error($sformatf("port 0 timed out %0d peer delay exchanges, which the model completes", lost));
  end

  missing = 0;
  for (int speed = 0; speed < 2; speed++) begin
    for (int kind = 0; kind < 2; kind++) begin
      for (int beats = 1; beats < ((kind == 0) ? 36 : 32); beats++) begin
        if (ecm_covered[kind][speed][beats] == 0) begin
          missing++;
          $display("egress_commit: %s at %s, cut after %0d beats not reached", (kind == 0) ? "Pdelay_Resp" : "Sync",
                   speed ? "1 Gb/s" : "100 Mb/s", beats);
        end
      end
    end
  end
  $display("egress_commit: %0d cuts, %0d beat positions not reached, %0d Pdelay_Resp_Follow_Ups checked (%0d wrong), relay checked %0d failed %0d",
           ecm_cuts, missing, ecm_rfu_checked, ecm_rfu_wrong, inst[0].relay_checked, inst[0].relay_failed);
  if (missing > 6) inst[0].error($sformatf("%0d beat positions were not cut", missing));
  finish(1);
endtask
