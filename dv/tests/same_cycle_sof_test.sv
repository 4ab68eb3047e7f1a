// One-step edits with ingress and egress sof in the same cycle on every port (DR-28)

localparam int SCS_MAX_INJECT = 160;
localparam int SCS_MIN_GAP = 100;

atw_node scs_nodes[NP];
atw_link scs_links[NP];
int scs_injected[NP];
longint scs_last_inject[NP];
int scs_same_sync[NP];
int scs_same_resp[NP];
int scs_same_other[NP];
bit scs_refill;

// A Pdelay_Req of the test's own requester, held for the next egress sof of port p
function automatic void scs_hold_request(int p);
  atw_msg_t msg;
  atw_wire_frame f;
  msg = atw_msg_default(`ATW_MSG_PDELAY_REQ);
  msg.src_id = {64'h00_1B_19_FF_FE_00_0E_00 | 64'(p), 16'd1};
  msg.seq = 16'(scs_injected[p]);
  f = new();
  f.data = rel_frame(msg);
  inst[0].rx_on_tx_sof[p].push_back(f);
  scs_injected[p]++;
endfunction

// Neighbours on the ports above 1, each answering the design's Pdelay_Req
task automatic scs_attach_neighbours();
  for (int p = 2; p < NP; p++) begin
    scs_links[p] = new($sformatf("side%0d", p));
    scs_links[p].set_delay(100.0, 0.0);
    scs_links[p].down.to_model = 1;
    scs_nodes[p] = new($sformatf("neighbour%0d", p), 64'h00_1B_19_FF_FE_00_0C_00 | 64'(p));
    scs_nodes[p].rx_wire = scs_links[p].down;
    scs_nodes[p].tx_wire = scs_links[p].up;
    scs_nodes[p].link_mean_ns = 100.0;
    scs_nodes[p].pd_tolerance_ns = 1000.0;
    inst[0].tx_wire[p] = scs_links[p].down;
    inst[0].rx_wire[p] = scs_links[p].up;
    inst[0].link_up[p] = 1;
    inst[0].master_port[p] = 1;
    scs_nodes[p].run();
  end
  scs_nodes[0] = gm;
  scs_nodes[1] = partner;
endtask

// Follow PHY TX and MAC RX of every port: check each one-step Sync and
// Pdelay_Resp with the one-step models, and note whether a PHY RX sof came
// in the cycle in which its sof was accepted
task automatic scs_monitor();
  atw_bytes_t tx_bytes[NP];
  atw_bytes_t rx_bytes[NP];
  bit tx_open[NP];
  bit rx_open[NP];
  bit tx_same[NP];
  longint tx_cycle[NP];
  int tx_phase[NP];
  atw_fine_t tx_tod[NP][ND];
  atw_fine_t rx_ts[NP];
  logic [15:0] data;
  int scs_started[NP];
  for (int p = 0; p < NP; p++) begin
    tx_open[p] = 0;
    rx_open[p] = 0;
    scs_started[p] = 0;
    scs_last_inject[p] = 0;
  end
  forever begin
    rel_after_tick();
    if (!inst[0].rst_n) continue;
    for (int p = 0; p < NP; p++) begin
      // Hold the next request once the last one is SCS_MIN_GAP cycles old, so
      // every port stays below the Pdelay rate of its line
      if (scs_refill && inst[0].rx_on_tx_sof[p].size() == 0 && scs_injected[p] < SCS_MAX_INJECT &&
          inst[0].cycle - scs_last_inject[p] >= SCS_MIN_GAP) begin
        scs_hold_request(p);
      end
      if (inst[0].vif.phy_tx_valid[p] === 1'b1 && inst[0].vif.phy_tx_ready[p] === 1'b1) begin
        if (inst[0].vif.phy_tx_sof[p]) begin
          tx_open[p] = 1;
          tx_bytes[p].delete();
          tx_cycle[p] = inst[0].cycle;
          tx_phase[p] = inst[0].tx_phase[p];
          tx_same[p] = inst[0].vif.phy_rx_valid[p] === 1'b1 && inst[0].vif.phy_rx_sof[p] === 1'b1;
          for (int d = 0; d < ND; d++) tx_tod[p][d] = inst[0].tod_fine(d);
          if (inst[0].rx_same_cycle[p] != scs_started[p]) begin
            scs_started[p] = inst[0].rx_same_cycle[p];
            scs_last_inject[p] = inst[0].cycle;
          end
        end
        if (tx_open[p]) begin
          data = inst[0].vif.phy_tx_data[16*p+:16];
          tx_bytes[p].push_back(data[15:8]);
          if (!(inst[0].vif.phy_tx_eof[p] && inst[0].vif.phy_tx_odd[p])) tx_bytes[p].push_back(data[7:0]);
          if (inst[0].vif.phy_tx_eof[p]) begin
            tx_open[p] = 0;
            scs_tx_frame(p, tx_bytes[p], tx_cycle[p], tx_phase[p], tx_tod[p], inst[0].vif.phy_tx_err[p], tx_same[p]);
          end
        end
      end
      if (inst[0].vif.mac_rx_valid[p] === 1'b1) begin
        if (inst[0].vif.mac_rx_sof[p]) begin
          rx_open[p] = 1;
          rx_bytes[p].delete();
          rx_ts[p] = inst[0].mac_rx_ts_fine[p];
        end
        if (rx_open[p]) begin
          data = inst[0].vif.mac_rx_data[16*p+:16];
          rx_bytes[p].push_back(data[15:8]);
          if (!(inst[0].vif.mac_rx_eof[p] && inst[0].vif.mac_rx_odd[p])) rx_bytes[p].push_back(data[7:0]);
          if (inst[0].vif.mac_rx_eof[p]) begin
            rx_open[p] = 0;
            if (!inst[0].vif.mac_rx_err[p]) onestep_rx_frame(0, p, rx_bytes[p], rx_ts[p]);
          end
        end
      end
    end
  end
endtask

function automatic void scs_tx_frame(int p, atw_bytes_t frame, longint cycle, int phase, atw_fine_t tod[ND], bit err,
                                     bit same);
  int checked_sync;
  int checked_resp;
  checked_sync = onestep_sync_checked[0];
  checked_resp = onestep_resp_checked[0];
  onestep_tx_frame(0, p, frame, cycle, phase, tod, err);
  if (!same) return;
  if (onestep_sync_checked[0] != checked_sync) scs_same_sync[p]++;
  else if (onestep_resp_checked[0] != checked_resp) scs_same_resp[p]++;
  else scs_same_other[p]++;
endfunction

task automatic test_same_cycle_sof();
  int role;
  logic [31:0] status;
  start_watchdog(1_200_000);
  hops = 1;
  onestep_clear_counts();
  build_line(1, 100.0);
  scs_attach_neighbours();
  gm.sync_interval_ns = 30_000.0;

  // The test's requests hold the neighbours' frames back, which the
  // neighbours see as a longer link, and the one-step check holds every
  // answer to its own request's ingress time
  gm.pd_tolerance_ns = 1000.0;
  partner.pd_tolerance_ns = 1000.0;

  // The slave port sends only Pdelay frames, so the grandmaster asks for a
  // one-step answer more often to give that port's chain more starts
  gm.pdelay_interval_ns = 30_000.0;
  gm.follow_up_gap_ns = 2000.0;
  gm.osc.set_freq_ppm(45.0);
  set_oscillator(inst[0].osc, 80.0, 0.0);
  for (int p = 0; p < NP; p++) begin
    scs_injected[p] = 0;
    scs_same_sync[p] = 0;
    scs_same_resp[p] = 0;
    scs_same_other[p] = 0;
  end
  scs_refill = 0;
  $display("same_cycle_sof: %0d ports, %0d domains, slave port 0, one-step master ports 1 to %0d", NP, ND, NP - 1);
  fork
    scs_monitor();
  join_none
  power_up(1);
  configure(0);

  // Every port one-step, for Sync on the master ports and Pdelay_Resp everywhere
  role = ROLE_SLAVE;
  for (int p = 1; p < NP; p++) role |= ROLE_MASTER << (2 * p);
  for (int p = 2; p < NP; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)});
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  apb_write(0, PORT_ROLE(0), role);
  apb_write(0, SYNC_INTERVAL(0), 2400);
  apb_write(0, PD_INTERVAL, 8000);
  apb_write(0, PD_TIMEOUT, 4000);
  for (int p = 0; p < NP; p++) onestep_configure(0, p, p != 0, 1, 1);
  gm.run();
  partner.run();
  for (int p = 1; p < NP; p++) begin
    automatic int port = p;
    fork
      onestep_signal(scs_nodes[port], ANNOUNCE_NS, 1);
    join_none
  end

  // Wait until every port is asCapable and sends one-step
  wait_ns(400_000.0);
  for (int p = 0; p < NP; p++) begin
    apb_read(0, PD_STATUS(p), status);
    if (!status[0]) inst[0].error($sformatf("port %0d not asCapable", p));
  end
  onestep_show_oper(0, 0);

  // From now on every egress sof of a port meets a Pdelay_Req on PHY RX
  onestep_strict = 1;
  scs_refill = 1;
  wait_ns(900_000.0);
  scs_refill = 0;
  wait_ns(20_000.0);

  for (int p = 0; p < NP; p++) begin
    $display("same_cycle_sof: port %0d, %0d Pdelay_Req started with an egress sof (%0d neighbour frames held back); in the same cycle as a PHY RX sof: %0d one-step Syncs, %0d one-step Pdelay_Resps, %0d other frames checked",
             p, inst[0].rx_same_cycle[p], inst[0].rx_displaced[p], scs_same_sync[p], scs_same_resp[p], scs_same_other[p]);
    if (p > 0 && scs_same_sync[p] < 10) begin
      inst[0].error($sformatf("port %0d: only %0d one-step Syncs left with a PHY RX sof in the same cycle", p,
                              scs_same_sync[p]));
    end
    if (scs_same_resp[p] < 10) begin
      inst[0].error($sformatf("port %0d: only %0d one-step Pdelay_Resps left with a PHY RX sof in the same cycle", p,
                              scs_same_resp[p]));
    end
  end
  onestep_report(1, 20, 20);
  $display("same_cycle_sof: one-step Syncs checked %0d failed %0d, one-step Pdelay_Resps checked %0d failed %0d, mode errors %0d",
           onestep_sync_checked[0], onestep_sync_failed[0], onestep_resp_checked[0], onestep_resp_failed[0],
           onestep_mode_errors[0]);
  finish(1);
endtask
