// Idle cycle between two PHY TX frames under PHY TX stalls

localparam int GAP_FRAME_BYTES = 64;
localparam int GAP_HOLD_BEAT = 14;
localparam int GAP_DIRECTED_FRAMES = 12;
localparam int GAP_RANDOM_ROUNDS = 8;

// Frame pairs seen on PHY TX of each port and the shortest run of idle
// cycles between an eof taken and the next valid beat, with its cycles
bit gap_open[NP];
bit gap_after_eof[NP];
longint gap_eof[NP];
longint gap_sof[NP];
int gap_phase[NP];
atw_bytes_t gap_bytes[NP];
int gap_pairs[NP];
int gap_min[NP];
longint gap_min_eof[NP];
longint gap_min_next[NP];
int gap_local[NP];
int gap_transit[NP];

function automatic void gap_clear();
  for (int p = 0; p < NP; p++) begin
    gap_pairs[p] = 0;
    gap_min[p] = 1_000_000;
    gap_min_eof[p] = -1;
    gap_min_next[p] = -1;
    gap_local[p] = 0;
    gap_transit[p] = 0;
  end
endfunction

// Sort one PHY TX frame: transit frames go to the transit check, and own
// layer-2 PTP messages are counted as local frames
function automatic void gap_frame(int p, atw_bytes_t frame, longint cycle, int phase, bit err);
  atw_parsed_t parsed;
  if (frame.size() >= 12 && atw_get(frame, 6, 6) == TC_SRC_MAC) begin
    gap_transit[p]++;
    tc_check_frame(0, p, frame, cycle, phase);
    return;
  end
  parsed = atw_parse(frame);
  if (!err && parsed.is_ptp && parsed.encap == ATW_ENC_L2) gap_local[p]++;
endfunction

// Follow PHY TX of every port after each tick
task automatic gap_watch();
  for (int p = 0; p < NP; p++) begin
    gap_open[p] = 0;
    gap_after_eof[p] = 0;
  end
  forever begin
    rel_after_tick();
    for (int p = 0; p < NP; p++) begin
      bit valid;
      logic [15:0] data;
      valid = inst[0].vif.phy_tx_valid[p] === 1'b1;

      // Measure the idle run from the last eof to this valid beat
      if (gap_after_eof[p] && valid) begin
        int gap;
        gap = int'(inst[0].cycle - gap_eof[p] - 1);
        gap_pairs[p]++;
        if (gap < gap_min[p]) begin
          gap_min[p] = gap;
          gap_min_eof[p] = gap_eof[p];
          gap_min_next[p] = inst[0].cycle;
        end
        gap_after_eof[p] = 0;
      end
      if (!valid || inst[0].vif.phy_tx_ready[p] !== 1'b1) continue;

      // Collect the beats taken
      if (inst[0].vif.phy_tx_sof[p]) begin
        gap_open[p] = 1;
        gap_bytes[p].delete();
        gap_sof[p] = inst[0].cycle;
        gap_phase[p] = inst[0].tx_phase[p];
      end
      if (!gap_open[p]) continue;
      data = inst[0].vif.phy_tx_data[16*p+:16];
      gap_bytes[p].push_back(data[15:8]);
      if (!(inst[0].vif.phy_tx_eof[p] && inst[0].vif.phy_tx_odd[p])) gap_bytes[p].push_back(data[7:0]);
      if (inst[0].vif.phy_tx_eof[p]) begin
        gap_open[p] = 0;
        gap_eof[p] = inst[0].cycle;
        gap_after_eof[p] = 1;
        gap_frame(p, gap_bytes[p], gap_sof[p], gap_phase[p], inst[0].vif.phy_tx_err[p]);
      end
    end
  end
endtask

// Check the shortest idle run of the ports below ports against the one idle
// cycle that the frame switch rule asks for
function automatic void gap_check(string label, int ports, int min_pairs);
  for (int p = 0; p < ports; p++) begin
    $display("tx_gap: %s, port %0d: %0d frame pairs, shortest idle run %0d cycles (eof in cycle %0d, next valid in cycle %0d), specification at least 1",
             label, p, gap_pairs[p], gap_min[p], gap_min_eof[p], gap_min_next[p]);
    if (gap_pairs[p] < min_pairs) begin
      inst[0].error($sformatf("%s: port %0d showed only %0d frame pairs", label, p, gap_pairs[p]));
    end
    if (gap_min[p] < 1) begin
      inst[0].error($sformatf("%s: port %0d PHY TX eof taken in cycle %0d and the next frame valid in cycle %0d, with no idle cycle between",
                              label, p, gap_min_eof[p], gap_min_next[p]));
    end
  end
endfunction

// MAC TX of port 0 sends 64-byte frames back to back, PHY TX ready is high
// but for the first cycle in which beat 14 of one frame is offered, when the
// eof of that frame has just entered the editor
task automatic gap_directed();
  int checked;
  longint hold;
  checked = inst[0].mac_frames_checked[0];
  gap_clear();
  inst[0].tx_ready_held[0] = 1;
  inst[0].tx_stall_pct[0] = 0;
  for (int n = 0; n < GAP_DIRECTED_FRAMES; n++) inst[0].mac_send(0, inst[0].mac_data_frame(0, GAP_FRAME_BYTES, n));
  while (inst[0].tx_frames[0] < 4) rel_after_tick();
  inst[0].tx_hold_cycles[0] = 1;
  inst[0].tx_hold_beat[0] = GAP_HOLD_BEAT;
  wait_mac_idle(0, 0, 100_000.0);
  wait_cycles(0, 200);
  hold = inst[0].tx_hold_cycle[0];
  $display("tx_gap: directed, ready low only in cycle %0d, the first in which beat %0d of a frame was offered",
           hold, GAP_HOLD_BEAT);
  if (hold < 0) inst[0].error("directed: the ready hold never met beat 14 of a frame");
  if (inst[0].mac_frames_checked[0] - checked != GAP_DIRECTED_FRAMES) begin
    inst[0].error($sformatf("directed: %0d of %0d MAC frames reached PHY TX intact",
                            inst[0].mac_frames_checked[0] - checked, GAP_DIRECTED_FRAMES));
  end
  gap_check("directed", 1, GAP_DIRECTED_FRAMES - 1);
  inst[0].tx_ready_held[0] = 0;
endtask

// Every port sends MAC, transit and local frames while PHY TX ready stalls
// at random, at a rate that changes from round to round
task automatic gap_random();
  int checked[NP];
  int mac_sent[NP];
  int serial;
  int role;
  gap_clear();
  serial = 0;
  inst[0].transit_src_mac = TC_SRC_MAC;
  tc_serial = 0;
  tc_checked = 0;
  tc_edited = 0;
  tc_unchanged = 0;
  tc_failed = 0;
  configure(0);

  // Own grandmaster of domain 0 on every port, with Sync and Pdelay_Req often
  role = 0;
  for (int p = 0; p < NP; p++) role |= ROLE_MASTER << (2 * p);
  for (int p = 2; p < NP; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)});
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  apb_write(0, PORT_ROLE(0), role);
  apb_write(0, BMCA_CFG(0), 32'h1);
  apb_write(0, SYNC_INTERVAL(0), 1600);
  apb_write(0, PD_INTERVAL, 2400);
  apb_write(0, PD_TIMEOUT, 1200);
  for (int p = 0; p < NP; p++) begin
    tc_cfg[p] = 2'd0;
    checked[p] = inst[0].mac_frames_checked[p];
    mac_sent[p] = 0;
    inst[0].tx_ready_held[p] = 1;
  end

  for (int round = 0; round < GAP_RANDOM_ROUNDS; round++) begin
    for (int p = 0; p < NP; p++) begin
      inst[0].tx_stall_pct[p] = $urandom_range(60, 5);
      for (int n = 0; n < 12; n++) begin
        if ($urandom_range(2) == 0) begin
          tc_send(p, tc_build(`ATW_MSG_SYNC, $urandom_range(2), $urandom_range(2), 0, {$urandom, $urandom}, 1),
                  0, "transit Sync");
        end else begin
          inst[0].mac_send(p, inst[0].mac_data_frame(p, $urandom_range(200, GAP_FRAME_BYTES), serial++));
          mac_sent[p]++;
        end
      end
    end
    for (int p = 0; p < NP; p++) wait_mac_idle(0, p, 400_000.0);
    wait_cycles(0, 400);
    $display("tx_gap: random round %0d, frame pairs per port %0d %0d%s, local frames on port 0 %0d, transit checked %0d",
             round, gap_pairs[0], gap_pairs[1], (NP > 2) ? $sformatf(" %0d %0d", gap_pairs[2], gap_pairs[3]) : "",
             gap_local[0], tc_checked);
  end

  for (int p = 0; p < NP; p++) begin
    inst[0].tx_stall_pct[p] = 0;
    inst[0].tx_ready_held[p] = 0;
    $display("tx_gap: random, port %0d: %0d MAC frames sent, %0d intact at PHY TX, %0d transit and %0d local frames",
             p, mac_sent[p], inst[0].mac_frames_checked[p] - checked[p], gap_transit[p], gap_local[p]);
    if (inst[0].mac_frames_checked[p] - checked[p] != mac_sent[p]) begin
      inst[0].error($sformatf("random: port %0d, %0d of %0d MAC frames reached PHY TX intact", p,
                              inst[0].mac_frames_checked[p] - checked[p], mac_sent[p]));
    end
    if (tc_sent[p].size() != 0) inst[0].error($sformatf("random: %0d transit frames did not leave port %0d", tc_sent[p].size(), p));
    if (gap_transit[p] == 0) inst[0].error($sformatf("random: no transit frame left port %0d", p));
    if (gap_local[p] < 4) inst[0].error($sformatf("random: only %0d local frames left port %0d", gap_local[p], p));
  end
  if (tc_failed != 0) inst[0].error($sformatf("random: %0d transit frames changed", tc_failed));
  gap_check("random", NP, 60);
endtask

task automatic test_tx_gap();
  start_watchdog(1_500_000);
  hops = 1;
  for (int p = 0; p < NP; p++) inst[0].link_up[p] = 1;
  $display("tx_gap: %0d ports, directed case on port 0, then random stalls on every port", NP);
  fork
    gap_watch();
  join_none
  power_up(1);
  gap_directed();
  gap_random();
  finish(1);
endtask
