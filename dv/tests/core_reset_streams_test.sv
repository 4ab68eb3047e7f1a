// Core reset in the middle of PHY TX and MAC RX frames on every port

localparam int CRS_FRAME_MIN = 400;
localparam int CRS_FRAME_MAX = 600;
localparam int CRS_STALL_PCT = 30;

atw_wire crs_rx_wire[NP];
int crs_serial;

// Put a frame of random length on PHY RX of port p, arriving now
function automatic void crs_push_rx(int p, int length);
  atw_wire_frame f;
  f = new();
  f.data = inst[0].mac_data_frame(p, length, 1000 + crs_serial).data;
  crs_serial++;
  f.done = 1;
  f.id = -1;
  f.depart_ns = now_ns();
  f.arrive_ns = now_ns() - fine_to_ns(atw_ivl_to_fine(inst[0].rx_lat[p]));
  crs_rx_wire[p].stream.push_back(f);
endfunction

// Start one frame of 400 to 600 bytes on MAC TX and on PHY RX of every port
function automatic void crs_start_frames();
  for (int p = 0; p < NP; p++) begin
    atw_mac_frame f;
    f = inst[0].mac_data_frame(p, $urandom_range(CRS_FRAME_MAX, CRS_FRAME_MIN), crs_serial);
    crs_serial++;
    f.may_cut = 1;
    inst[0].mac_send(p, f);
    crs_push_rx(p, $urandom_range(CRS_FRAME_MAX, CRS_FRAME_MIN));
  end
endfunction

// Wait until every port has a PHY TX frame and a MAC RX frame open
task automatic crs_wait_open(output bit open);
  open = 0;
  for (int n = 0; n < 2000 && !open; n++) begin
    rel_after_tick();
    open = 1;
    for (int p = 0; p < NP; p++) if (!inst[0].tx_in_frame[p] || !inst[0].mac_rx_open[p]) open = 0;
  end
endtask

// One core reset of length cycles, offset cycles after the frames opened
task automatic crs_trial(int length, int offset);
  bit open;
  bit tx_open[NP];
  bit rx_open[NP];
  int tx_err[NP];
  int rx_closed[NP];
  int tx_sent[NP];
  int rx_seen[NP];
  longint first;
  crs_start_frames();
  crs_wait_open(open);
  if (!open) begin
    inst[0].error($sformatf("reset of %0d cycles: the frames never opened on every port", length));
    return;
  end
  if (offset > 0) rel_after_tick(offset);
  for (int p = 0; p < NP; p++) begin
    tx_open[p] = inst[0].tx_in_frame[p] || inst[0].tx_sof_waiting[p];
    rx_open[p] = inst[0].mac_rx_open[p];
    tx_err[p] = inst[0].tx_err_frames[p];
    rx_closed[p] = inst[0].mac_rx_cut_closed[p];
    foreach (inst[0].mac_expect[p][k]) inst[0].mac_expect[p][k].may_cut = 1;
  end

  // rst_n low at the next length rising edges
  first = inst[0].cycle + 1;
  inst[0].set_reset(0);
  if (length > 1) rel_after_tick(length - 1);
  inst[0].release_request = 1;
  rel_after_tick(1);
  rel_after_tick(1500);

  // Each open frame ended with an eof beat carrying err
  for (int p = 0; p < NP; p++) begin
    $display("core_reset_streams: reset cycles %0d to %0d, port %0d: PHY TX frame %s, %0d ended with err; MAC RX frame %s, %0d closed with eof and err",
             first, first + length - 1, p, tx_open[p] ? "open" : "closed", inst[0].tx_err_frames[p] - tx_err[p],
             rx_open[p] ? "open" : "closed", inst[0].mac_rx_cut_closed[p] - rx_closed[p]);
    if (inst[0].tx_err_frames[p] - tx_err[p] != int'(tx_open[p])) begin
      inst[0].error($sformatf("reset from cycle %0d: port %0d PHY TX frames ended with err %0d, expected %0d",
                              first, p, inst[0].tx_err_frames[p] - tx_err[p], tx_open[p]));
    end
    if (inst[0].mac_rx_cut_closed[p] - rx_closed[p] != int'(rx_open[p])) begin
      inst[0].error($sformatf("reset from cycle %0d: port %0d MAC RX frames closed with eof and err %0d, expected %0d",
                              first, p, inst[0].mac_rx_cut_closed[p] - rx_closed[p], rx_open[p]));
    end
  end

  // Frames after the reset pass intact
  for (int p = 0; p < NP; p++) begin
    tx_sent[p] = inst[0].mac_frames_checked[p];
    rx_seen[p] = inst[0].mac_rx_frames[p];
    for (int n = 0; n < 2; n++) begin
      inst[0].mac_send(p, inst[0].mac_data_frame(p, $urandom_range(300, 64), crs_serial));
      crs_serial++;
      crs_push_rx(p, $urandom_range(300, 64));
    end
  end
  for (int p = 0; p < NP; p++) wait_mac_idle(0, p, 100_000.0);
  rel_after_tick(1000);
  for (int p = 0; p < NP; p++) begin
    $display("core_reset_streams: after the reset from cycle %0d, port %0d: %0d of 2 MAC TX frames intact at PHY TX, %0d of 2 PHY RX frames on MAC RX",
             first, p, inst[0].mac_frames_checked[p] - tx_sent[p], inst[0].mac_rx_frames[p] - rx_seen[p]);
    if (inst[0].mac_frames_checked[p] - tx_sent[p] != 2 || inst[0].mac_rx_frames[p] - rx_seen[p] != 2) begin
      inst[0].error($sformatf("after the reset from cycle %0d, port %0d passed %0d of 2 MAC TX frames intact and %0d of 2 PHY RX frames to MAC RX",
                              first, p, inst[0].mac_frames_checked[p] - tx_sent[p], inst[0].mac_rx_frames[p] - rx_seen[p]));
    end
  end
endtask

task automatic test_core_reset_streams();
  int offsets[4] = '{0, 23, 71, 140};
  start_watchdog(600_000);
  hops = 1;
  crs_serial = 0;
  for (int p = 0; p < NP; p++) begin
    crs_rx_wire[p] = new($sformatf("rx%0d", p));
    inst[0].rx_wire[p] = crs_rx_wire[p];
    inst[0].link_up[p] = 1;
    inst[0].tx_ready_held[p] = 1;
    inst[0].tx_stall_pct[p] = CRS_STALL_PCT;
  end
  $display("core_reset_streams: %0d ports, %0d to %0d byte frames on MAC TX and PHY RX, PHY TX ready low in %0d%% of cycles",
           NP, CRS_FRAME_MIN, CRS_FRAME_MAX, CRS_STALL_PCT);
  power_up(1);
  apb_expect(0, ID, `ATW_ID_VALUE, "ID");
  for (int length = 1; length <= 4; length++) begin
    foreach (offsets[k]) begin
      $display("core_reset_streams: rst_n low for %0d cycles, %0d cycles after the frames opened", length, offsets[k]);
      crs_trial(length, offsets[k] + $urandom_range(3));
    end
  end
  for (int p = 0; p < NP; p++) begin
    $display("core_reset_streams: port %0d, %0d PHY TX frames (%0d with err), %0d MAC RX frames checked, %0d closed with err by a reset",
             p, inst[0].tx_frames[p], inst[0].tx_err_frames[p], inst[0].mac_rx_frames[p], inst[0].mac_rx_cut_closed[p]);
  end
  finish(1);
endtask
