// Power-up inside frames on every port

localparam int PUS_RESET_CYCLES = 7;
localparam int PUS_QUIET_END = 200;
localparam int PUS_RUN_END = 1500;
localparam int PUS_FAULTS_SHOWN = 5;

atw_wire pus_wire[MAX_HOPS][NP];
atw_msg_t pus_request_msg[MAX_HOPS][NP];
atw_bytes_t pus_request[MAX_HOPS][NP];
atw_bytes_t pus_mac_frame[MAX_HOPS][NP];
int pus_rx_after[MAX_HOPS][NP];
int pus_tx_left[MAX_HOPS][NP];
longint pus_send_cycle[MAX_HOPS];
int pus_finished;

// What each port showed from the end of the reset on
int pus_stray[MAX_HOPS][NP];
longint pus_stray_first[MAX_HOPS][NP];
bit pus_in_frame[MAX_HOPS][NP];
int pus_rx_frames[MAX_HOPS][NP];
atw_bytes_t pus_rx_bytes[MAX_HOPS][NP];
longint pus_tx_first[MAX_HOPS][NP];
int pus_idle_faults[MAX_HOPS];

// Count a failure of the test's own checks and always print it, because the
// per-instance error printout stops after 40 lines
function automatic void pus_fail(int i, string text);
  failures++;
  $display("ERROR inst%0d @%0.1f ns: %s", i, now_ns(), text);
endfunction

function automatic void pus_idle_fault(int i, string text);
  pus_idle_faults[i]++;
  if (pus_idle_faults[i] <= PUS_FAULTS_SHOWN) pus_fail(i, text);
  else failures++;
endfunction

function automatic bit pus_same(atw_bytes_t a, atw_bytes_t b);
  if (a.size() != b.size()) return 0;
  foreach (a[k]) if (a[k] != b[k]) return 0;
  return 1;
endfunction

// Watch the outputs of instance i in the cycle its tick has just driven
function automatic void pus_watch(int i);
  longint c;
  c = inst[i].cycle;

  // Check s_mac_tx_ready low after every reset edge. Cycle 0 is left out
  // because the ready register has no defined value before the first edge.
  if (c >= 1 && c <= PUS_RESET_CYCLES && inst[i].vif.mac_tx_ready != '0) begin
    pus_idle_fault(i, $sformatf("s_mac_tx_ready %b in cycle %0d, after a reset edge", inst[i].vif.mac_tx_ready, c));
  end
  if (c < PUS_RESET_CYCLES) return;

  for (int p = 0; p < NP; p++) begin
    // Collect MAC RX, and count every beat outside a frame
    if (inst[i].vif.mac_rx_valid[p] === 1'b1) begin
      logic [15:0] data;
      data = inst[i].vif.mac_rx_data[16*p+:16];
      if (inst[i].vif.mac_rx_sof[p] === 1'b1) begin
        pus_in_frame[i][p] = 1;
        pus_rx_bytes[i][p].delete();
      end else if (!pus_in_frame[i][p]) begin
        if (pus_stray[i][p] == 0) begin
          pus_stray_first[i][p] = c;
          pus_fail(i, $sformatf("port %0d: a beat of the PHY RX frame open at the power-up reset reached MAC RX in cycle %0d, without sof", p, c));
        end
        pus_stray[i][p]++;
      end
      if (pus_in_frame[i][p]) begin
        pus_rx_bytes[i][p].push_back(data[15:8]);
        if (!(inst[i].vif.mac_rx_eof[p] && inst[i].vif.mac_rx_odd[p])) pus_rx_bytes[i][p].push_back(data[7:0]);
        if (inst[i].vif.mac_rx_eof[p] === 1'b1) begin
          pus_in_frame[i][p] = 0;
          pus_rx_frames[i][p]++;
        end
      end
    end

    // Note the first PHY TX beat
    if (inst[i].vif.phy_tx_valid[p] === 1'b1 && pus_tx_first[i][p] < 0) pus_tx_first[i][p] = c;
  end

  // Check that no interrupt or generator output rises
  if (inst[i].vif.irq !== 1'b0) pus_idle_fault(i, $sformatf("irq %b in cycle %0d with IRQ_ENABLE 0", inst[i].vif.irq, c));
  if (inst[i].vif.periodic_out !== '0 || inst[i].vif.gate_start !== '0) begin
    pus_idle_fault(i, $sformatf("periodic_out %b, gate_start %b in cycle %0d with no generator enabled",
                                inst[i].vif.periodic_out, inst[i].vif.gate_start, c));
  end
  if (pus_send_cycle[i] >= 0) return;

  // Check the APB outputs before the first access
  if (inst[i].vif.pready !== 1'b0 || inst[i].vif.pslverr !== 1'b0) begin
    pus_idle_fault(i, $sformatf("PREADY %b, PSLVERR %b in cycle %0d with no APB access", inst[i].vif.pready,
                                inst[i].vif.pslverr, c));
  end

  // Check that every domain clock restarts at zero in epoch 0
  for (int d = 0; d < ND; d++) begin
    logic [47:0] seconds;
    logic [29:0] nanoseconds;
    logic [3:0] epoch;
    seconds = inst[i].vif.tod_sec[`ATW_SEC_W*d+:`ATW_SEC_W];
    nanoseconds = inst[i].vif.tod_ns[`ATW_NS_W*d+:`ATW_NS_W];
    epoch = inst[i].vif.tod_epoch[4*d+:4];
    if (seconds != 0 || epoch != 0 || longint'(nanoseconds) > 13 * (c - 5)) begin
      pus_idle_fault(i, $sformatf("domain %0d shows %0d s %0d ns, epoch %0d, in cycle %0d after the power-up reset",
                                  d, seconds, nanoseconds, epoch, c));
    end
  end
endfunction

task automatic pus_monitor(int i);
  forever begin
    wait_cycles(i, 1);
    #1;
    pus_watch(i);
  end
endtask

// Put a whole frame on PHY RX of port p of instance i, arriving now
function automatic void pus_push_rx(int i, int p, atw_bytes_t frame);
  atw_wire_frame f;
  f = new();
  f.data = frame;
  f.done = 1;
  f.id = -1;
  f.depart_ns = now_ns();
  f.arrive_ns = now_ns() - fine_to_ns(atw_ivl_to_fine(inst[i].rx_lat[p]));
  pus_wire[i][p].stream.push_back(f);
endfunction

// Set up the tails of instance i and drive its cycle 0
function automatic void pus_prepare(int i);
  inst[i].keep_records = 1;
  set_oscillator(inst[i].osc, 90.0, 0.0);
  pus_send_cycle[i] = -1;
  pus_idle_faults[i] = 0;
  for (int p = 0; p < NP; p++) begin
    int rx_first;
    int tx_first;
    int odd;
    atw_bytes_t rx_data;
    atw_bytes_t tx_data;
    pus_wire[i][p] = new($sformatf("inst%0d_rx%0d", i, p));
    inst[i].rx_wire[p] = pus_wire[i][p];
    inst[i].link_up[p] = 1;
    inst[i].speed_1g[p] = 1;
    pus_stray[i][p] = 0;
    pus_stray_first[i][p] = -1;
    pus_in_frame[i][p] = 0;
    pus_rx_frames[i][p] = 0;
    pus_tx_first[i][p] = -1;

    // Pick a PHY RX tail that ends rx_after beats after the reset
    rx_first = $urandom_range(40, 8);
    pus_rx_after[i][p] = $urandom_range(60, 10);
    odd = $urandom_range(1);
    rx_data = inst[i].mac_data_frame(p, 2 * (rx_first + PUS_RESET_CYCLES + pus_rx_after[i][p]) - odd, 10 + p).data;

    // Pick a MAC TX tail, held until every beat is taken
    tx_first = $urandom_range(40, 4);
    pus_tx_left[i][p] = $urandom_range(60, 10);
    tx_data = inst[i].mac_data_frame(p, 2 * (tx_first + pus_tx_left[i][p]), 20 + p).data;
    inst[i].start_tails(p, rx_data, rx_first, tx_data, tx_first);
  end
  inst[i].open_pcap();
  inst[i].tick();
endfunction

// Check the frames on PHY TX of port p of instance i
function automatic void pus_check_frames(int i, int p);
  atw_phy_record request_record;
  atw_phy_record response_record;
  int counts[4];
  int other;
  request_record = null;
  response_record = null;
  counts = '{default: 0};
  other = 0;
  foreach (inst[i].rx_records[p][k]) begin
    if (pus_same(inst[i].rx_records[p][k].data, pus_request[i][p])) request_record = inst[i].rx_records[p][k];
  end
  if (request_record == null) begin
    pus_fail(i, $sformatf("port %0d: the test's Pdelay_Req never played on PHY RX", p));
    return;
  end
  if (!inst[i].local_valid) begin
    pus_fail(i, "no MAC RX timestamp aligned the LocalClock model");
    return;
  end

  foreach (inst[i].tx_records[p][k]) begin
    atw_phy_record r;
    atw_msg_t msg;
    atw_fine_t stamp;
    r = inst[i].tx_records[p][k];
    if (r.err) begin
      pus_fail(i, $sformatf("port %0d: PHY TX frame from cycle %0d ended with err", p, r.sof_cycle));
      continue;
    end
    if (pus_same(r.data, pus_mac_frame[i][p])) begin
      counts[0]++;
      continue;
    end
    msg = inst[i].frame_msg(r.data);
    case (inst[i].frame_type(r.data))
      `ATW_MSG_PDELAY_REQ: counts[1]++;

      // Check the Pdelay_Resp against the request and its t2
      `ATW_MSG_PDELAY_RESP: begin
        counts[2]++;
        response_record = r;
        stamp = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(msg.corr);
        if (msg.seq != pus_request_msg[i][p].seq || msg.req_id != pus_request_msg[i][p].src_id ||
            !msg.flags[`ATW_FLAG_TWO_STEP] || stamp != inst[i].ingress_ts(p, request_record.sof_cycle, request_record.phase)) begin
          pus_fail(i, $sformatf("port %0d: Pdelay_Resp seq %0d to %h, twoStep %0b, t2 %0.5f ns; expected seq %0d to %h, two-step, t2 %0.5f ns",
                                p, msg.seq, msg.req_id, msg.flags[`ATW_FLAG_TWO_STEP], fine_to_ns(stamp),
                                pus_request_msg[i][p].seq, pus_request_msg[i][p].src_id,
                                fine_to_ns(inst[i].ingress_ts(p, request_record.sof_cycle, request_record.phase))));
        end
      end

      // Check t3 against the egress time of the Pdelay_Resp
      `ATW_MSG_PDELAY_RFU: begin
        counts[3]++;
        stamp = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(msg.corr);
        if (response_record == null) begin
          pus_fail(i, $sformatf("port %0d: Pdelay_Resp_Follow_Up before any Pdelay_Resp", p));
        end else if (msg.seq != pus_request_msg[i][p].seq || msg.req_id != pus_request_msg[i][p].src_id ||
                     stamp != inst[i].egress_ts(p, response_record.sof_cycle, response_record.phase)) begin
          pus_fail(i, $sformatf("port %0d: Pdelay_Resp_Follow_Up seq %0d to %h, t3 %0.5f ns; expected seq %0d to %h, t3 %0.5f ns",
                                p, msg.seq, msg.req_id, fine_to_ns(stamp), pus_request_msg[i][p].seq,
                                pus_request_msg[i][p].src_id,
                                fine_to_ns(inst[i].egress_ts(p, response_record.sof_cycle, response_record.phase))));
        end
      end
      default: other++;
    endcase
  end

  // Expect the MAC frame, the first Pdelay_Req after CLOCK_ID and the answer, once each
  $display("powerup_streams: inst%0d port %0d PHY TX after the reset: MAC frame %0d, Pdelay_Req %0d, Pdelay_Resp %0d, Pdelay_Resp_Follow_Up %0d, other %0d",
           i, p, counts[0], counts[1], counts[2], counts[3], other);
  if (counts[0] != 1 || counts[1] != 1 || counts[2] != 1 || counts[3] != 1 || other != 0) begin
    pus_fail(i, $sformatf("port %0d: PHY TX sent %0d MAC frames, %0d Pdelay_Req, %0d Pdelay_Resp, %0d Pdelay_Resp_Follow_Up and %0d other frames, expected one of the first four and no other",
                          p, counts[0], counts[1], counts[2], counts[3], other));
  end
endfunction

task automatic pus_check(int i);
  for (int p = 0; p < NP; p++) begin
    logic [31:0] rx[16];
    logic [31:0] value;
    logic [31:0] expected;

    // Report the PHY RX tail and fail on any of its beats on MAC RX
    $display("powerup_streams: inst%0d port %0d: PHY RX tail of %0d beats after the reset, MAC RX beats outside a frame %0d%s, MAC RX frames %0d",
             i, p, pus_rx_after[i][p], pus_stray[i][p],
             (pus_stray[i][p] > 0) ? $sformatf(" from cycle %0d", pus_stray_first[i][p]) : "", pus_rx_frames[i][p]);
    if (pus_stray[i][p] != 0) begin
      pus_fail(i, $sformatf("port %0d: %0d MAC RX beats without sof from cycle %0d, the rest of the PHY RX frame open at the power-up reset",
                            p, pus_stray[i][p], pus_stray_first[i][p]));
    end

    // Check that the next PHY RX sof started a frame
    if (pus_rx_frames[i][p] != 1 || !pus_same(pus_rx_bytes[i][p], pus_request[i][p])) begin
      pus_fail(i, $sformatf("port %0d: MAC RX showed %0d frames after the reset, expected the test's Pdelay_Req alone",
                            p, pus_rx_frames[i][p]));
    end

    // Check that only the Pdelay_Req was counted
    for (int k = 15; k >= 0; k--) apb_read(i, PORT_REG(p, 4 * k), rx[k]);
    for (int k = 0; k < 16; k++) begin
      expected = (k <= 2) ? 1 : 0;
      if (rx[k] != expected) pus_fail(i, $sformatf("port %0d RX counter at %h reads %0d, expected %0d", p, 4 * k, rx[k], expected));
    end

    // Check the peer delay counters
    apb_read(i, PD_PORT(p, 'h24), value);
    if (value != 1) pus_fail(i, $sformatf("port %0d RX_REQ reads %0d, expected 1", p, value));
    apb_read(i, PD_PORT(p, 'h28), value);
    if (value != 1) pus_fail(i, $sformatf("port %0d TX_RESP reads %0d, expected 1", p, value));
    apb_read(i, PD_PORT(p, 'h10), value);
    if (value != 1) pus_fail(i, $sformatf("port %0d TX_REQ reads %0d, expected 1", p, value));

    // Check HEADLESS_DROP against the tail beats taken out of reset
    apb_read(i, PORT_TX(p, 'h48), value);
    $display("powerup_streams: inst%0d port %0d: MAC TX tail of %0d beats, %0d taken after the reset, HEADLESS_DROP %0d, first PHY TX beat in cycle %0d, frames offered from cycle %0d",
             i, p, pus_tx_left[i][p], inst[i].mac_tail_taken[p], value, pus_tx_first[i][p], pus_send_cycle[i]);
    if (value != inst[i].mac_tail_taken[p]) begin
      pus_fail(i, $sformatf("port %0d HEADLESS_DROP reads %0d, but %0d beats of the MAC TX tail were taken after the reset",
                            p, value, inst[i].mac_tail_taken[p]));
    end
    apb_read(i, PORT_TX(p, 'h4C), value);
    if (value != 1) pus_fail(i, $sformatf("port %0d MAC_FRAMES reads %0d, expected 1", p, value));

    // Check that PHY TX stayed idle until the first frame was offered
    if (pus_tx_first[i][p] >= 0 && pus_tx_first[i][p] < pus_send_cycle[i]) begin
      pus_fail(i, $sformatf("port %0d PHY TX valid in cycle %0d, before any frame was offered or CLOCK_ID written (cycle %0d)",
                            p, pus_tx_first[i][p], pus_send_cycle[i]));
    end
    pus_check_frames(i, p);
  end
endtask

task automatic pus_run(int i);
  // Release rst_n in the tick of cycle 7
  wait_cycles(i, PUS_RESET_CYCLES - 1);
  #1;
  inst[i].release_request = 1;

  // Let both tails end with nothing sent
  while (inst[i].cycle < PUS_QUIET_END) wait_cycles(i, 1);
  #1;
  for (int p = 0; p < NP; p++) begin
    if (inst[i].mac_tail[p]) begin
      pus_fail(i, $sformatf("port %0d: MAC TX still offers the tail in cycle %0d, %0d of its %0d beats taken",
                            p, inst[i].cycle, inst[i].mac_tail_taken[p], pus_tx_left[i][p]));
    end
  end

  // Offer a Pdelay_Req and a MAC frame on every port, then write the identity
  pus_send_cycle[i] = inst[i].cycle;
  for (int p = 0; p < NP; p++) begin
    atw_mac_frame f;
    pus_request_msg[i][p] = atw_msg_default(`ATW_MSG_PDELAY_REQ);
    pus_request_msg[i][p].src_id = {64'h02_00_5E_FF_FE_00_00_00 | 64'(16 * i + p), 16'd1};
    pus_request_msg[i][p].seq = 16'($urandom_range(65535, 1));
    pus_request[i][p] = inst[i].frame_from(pus_request_msg[i][p], 48'h02_00_5E_00_10_00 | 48'(16 * i + p));
    pus_push_rx(i, p, pus_request[i][p]);
    f = inst[i].mac_data_frame(p, $urandom_range(300, 64), 30 + p);
    pus_mac_frame[i][p] = f.data;
    inst[i].mac_send(p, f);
  end
  for (int p = 0; p < NP; p++) begin
    apb_write(i, PORT_REG(p, TX_SRC_MAC_LO), {inst[i].clock_id[31:24], 8'(i), 8'h10, 8'(p)});
    apb_write(i, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  apb_write(i, CLOCK_ID_LO, inst[i].clock_id[31:0]);
  apb_write(i, CLOCK_ID_HI, inst[i].clock_id[63:32]);
  inst[i].clock_id_written = 1;

  while (inst[i].cycle < PUS_RUN_END) wait_cycles(i, 50);
  pus_check(i);
  $display("powerup_streams: inst%0d checked, %0d idle-output faults", i, pus_idle_faults[i]);
  pus_finished++;
endtask

task automatic test_powerup_streams();
  start_watchdog(20_000);
  pus_finished = 0;
  $display("powerup_streams: %0d instances of %0d ports at 1 Gb/s, rst_n low in cycles 0 to %0d, PHY RX and MAC TX inside frames from cycle 0",
           hops, NP, PUS_RESET_CYCLES - 1);
  for (int i = 0; i < hops; i++) pus_prepare(i);
  for (int i = 0; i < hops; i++) clock_on[i] = 1;

  // Start every process here, because Verilator shares a task argument that
  // a fork inside the task refers to between every running call of the task
  for (int i = 0; i < hops; i++) begin
    automatic int index = i;
    fork
      pus_monitor(index);
      pus_run(index);
    join_none
  end
  wait (pus_finished == hops);
  finish(hops);
endtask
