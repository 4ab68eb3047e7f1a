// Top-level testbench

`timescale 1ps / 1fs
`include "atw_defs.vh"

module tb_top;
  import atw_ref_pkg::*;
  import atw_model_pkg::*;
  import atw_bfm_pkg::*;
  import atw_regs_pkg::*;

  // Instances in the line, and the clocks that wait_cycles can name
`ifndef ATW_TB_NODES
  `define ATW_TB_NODES 4
`endif
  localparam int MAX_HOPS = `ATW_TB_NODES;
  localparam int MAX_CLOCKS = 8;
`ifndef ATW_TB_FIFO_DEPTH
  `define ATW_TB_FIFO_DEPTH 16
`endif
  localparam int FIFO_DEPTH = `ATW_TB_FIFO_DEPTH;

  // Compressed message intervals (log2 seconds) and their length in ns
  localparam int LOG_SYNC = -13;
  localparam int LOG_PDELAY = -10;
  localparam int LOG_ANNOUNCE = -10;
  localparam real SYNC_NS = 1.0e9 / 8192.0;
  localparam real PDELAY_NS = 1.0e9 / 1024.0;
  localparam real ANNOUNCE_NS = 1.0e9 / 1024.0;
  localparam logic [47:0] PTP_EPOCH_SEC = 48'd1_700_000_000;

  string test_name;
  int seed;
  int hops;
  string build_dir;
  longint watchdog_cycles;
  int failures;

  logic clk[MAX_CLOCKS];
  bit clock_on[MAX_CLOCKS];
  atw_instance inst[MAX_HOPS];
  atw_gm gm;
  atw_partner partner;
  atw_node peer[2];
  atw_link link[MAX_HOPS+1];

  // ------------------------------------------------------------------
  // Instances in a line, each on its own oscillator

  for (genvar i = 0; i < MAX_HOPS; i++) begin : g_node
    atw_dut_if #(.NP(NP), .ND(ND)) dif (.clk(clk[i]));

`ifdef ATW_TB_GATE
    // The netlist was synthesized at the size of the build and has no parameters
    atw_ptp dut (
`else
    atw_ptp #(
        .NUM_PORTS(NP),
        .NUM_DOMAINS(ND),
        .FIFO_DEPTH(FIFO_DEPTH)
    ) dut (
`endif
        .clk(clk[i]),
        .rst_n(dif.rst_n),
        .s_apb_psel(dif.psel),
        .s_apb_penable(dif.penable),
        .s_apb_pwrite(dif.pwrite),
        .s_apb_paddr(dif.paddr),
        .s_apb_pwdata(dif.pwdata),
        .s_apb_pstrb(dif.pstrb),
        .s_apb_pprot(dif.pprot),
        .s_apb_prdata(dif.prdata),
        .s_apb_pready(dif.pready),
        .s_apb_pslverr(dif.pslverr),
        .irq(dif.irq),
        .port_link_up(dif.port_link_up),
        .port_speed(dif.port_speed),
        .s_phy_rx_valid(dif.phy_rx_valid),
        .s_phy_rx_data(dif.phy_rx_data),
        .s_phy_rx_sof(dif.phy_rx_sof),
        .s_phy_rx_eof(dif.phy_rx_eof),
        .s_phy_rx_odd(dif.phy_rx_odd),
        .s_phy_rx_err(dif.phy_rx_err),
        .s_phy_rx_phase(dif.phy_rx_phase),
        .m_mac_rx_valid(dif.mac_rx_valid),
        .m_mac_rx_data(dif.mac_rx_data),
        .m_mac_rx_sof(dif.mac_rx_sof),
        .m_mac_rx_eof(dif.mac_rx_eof),
        .m_mac_rx_odd(dif.mac_rx_odd),
        .m_mac_rx_err(dif.mac_rx_err),
        .m_mac_rx_ts(dif.mac_rx_ts),
        .s_mac_tx_valid(dif.mac_tx_valid),
        .s_mac_tx_data(dif.mac_tx_data),
        .s_mac_tx_sof(dif.mac_tx_sof),
        .s_mac_tx_eof(dif.mac_tx_eof),
        .s_mac_tx_odd(dif.mac_tx_odd),
        .s_mac_tx_err(dif.mac_tx_err),
        .s_mac_tx_ready(dif.mac_tx_ready),
        .s_mac_tx_transit(dif.mac_tx_transit),
        .s_mac_tx_ts(dif.mac_tx_ts),
        .s_mac_tx_in_port(dif.mac_tx_in_port),
        .s_mac_tx_sw_req(dif.mac_tx_sw_req),
        .s_mac_tx_sw_tag(dif.mac_tx_sw_tag),
        .m_phy_tx_valid(dif.phy_tx_valid),
        .m_phy_tx_data(dif.phy_tx_data),
        .m_phy_tx_sof(dif.phy_tx_sof),
        .m_phy_tx_eof(dif.phy_tx_eof),
        .m_phy_tx_odd(dif.phy_tx_odd),
        .m_phy_tx_err(dif.phy_tx_err),
        .m_phy_tx_ready(dif.phy_tx_ready),
        .m_phy_tx_phase_valid(dif.phy_tx_phase_valid),
        .m_phy_tx_phase(dif.phy_tx_phase),
        .pps_in(dif.pps_in),
        .event_in(dif.event_in),
        .periodic_out(dif.periodic_out),
        .gate_start(dif.gate_start),
        .gate_phase(dif.gate_phase),
        .tod_sec(dif.tod_sec),
        .tod_ns(dif.tod_ns),
        .tod_frac(dif.tod_frac),
        .tod_epoch(dif.tod_epoch)
    );

    initial inst[i] = new(dif, i, build_dir);

    // Generate the clock from the oscillator, edge by edge
    logic [NP-1:0] mac_tx_ready_edge;
    initial begin
      real next;
      clk[i] = 0;
      wait (clock_on[i]);
      next = now_ns();
      forever begin
        next += inst[i].osc.period_ns(next) / 2.0;
        wait_until_ns(next);

        // Sample MAC TX ready before the rising edge, because the design
        // updates it at that edge and a read in the posedge process races with it
        if (!clk[i]) mac_tx_ready_edge = dif.mac_tx_ready;
        clk[i] = ~clk[i];
      end
    end

    always @(posedge clk[i]) inst[i].rising_edge(now_ns(), mac_tx_ready_edge);
    always @(negedge clk[i]) inst[i].tick();
  end

  // ------------------------------------------------------------------
  // Common steps

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic wait_cycles(int i, int n);
    case (i)
      0: repeat (n) @(negedge clk[0]);
      1: repeat (n) @(negedge clk[1]);
      2: repeat (n) @(negedge clk[2]);
      3: repeat (n) @(negedge clk[3]);
      4: repeat (n) @(negedge clk[4]);
      5: repeat (n) @(negedge clk[5]);
      6: repeat (n) @(negedge clk[6]);
      default: repeat (n) @(negedge clk[7]);
    endcase
  endtask

  task automatic wait_ns(real ns);
    #(ns * 1ns);
  endtask

  task automatic apb_write(int i, logic [15:0] addr, logic [31:0] data);
    bit slverr;
    inst[i].apb.write(addr, data, slverr);
    if (slverr) inst[i].error($sformatf("APB write %h = %h completed with PSLVERR", addr, data));
  endtask

  task automatic apb_read(int i, logic [15:0] addr, output logic [31:0] data);
    bit slverr;
    inst[i].apb.read(addr, data, slverr);
    if (slverr) inst[i].error($sformatf("APB read %h completed with PSLVERR", addr));
  endtask

  task automatic apb_expect(int i, logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(i, addr, data);
    if (data !== expected) inst[i].error($sformatf("%s reads %h, expected %h", what, data, expected));
  endtask

  // Fail a check that cannot run because its register is not specified yet
  task automatic missing_register(string register_name);
    failures++;
    $display("ERROR: register %s is not in the interface specification", register_name);
  endtask

  task automatic start_watchdog(longint cycles);
    watchdog_cycles = cycles;
    fork
      begin
        wait_ns(real'(cycles) * 12.5);
        fail($sformatf("watchdog: %s did not finish within %0d cycles", test_name, cycles));
      end
    join_none
  endtask

  // Random oscillator within the range, with a drift ramp
  function automatic void set_oscillator(atw_osc osc, real range_ppm, real drift_ppm_per_s);
    osc.set_freq_ppm((urand() * 2.0 - 1.0) * range_ppm);
    osc.set_drift((urand() * 2.0 - 1.0) * drift_ppm_per_s);
  endfunction

  task automatic power_up(int count);
    for (int i = 0; i < count; i++) begin
      inst[i].open_pcap();
      clock_on[i] = 1;
    end
    for (int i = 0; i < count; i++) wait_cycles(i, 1);
    for (int i = 0; i < count; i++) inst[i].set_reset(0);
    wait_cycles(0, 20);
    for (int i = 0; i < count; i++) inst[i].set_reset(1);
    wait_cycles(0, 4);
  endtask

  // Intervals in cycles of the nominal clock
  localparam int SYNC_CYCLES = 9766;
  localparam int PDELAY_CYCLES = 78125;
  localparam int ANNOUNCE_CYCLES = 78125;

  // Longest background MAC frame
  localparam int TRAFFIC_FRAME_MAX = 600;

  // Identity, domain 0, compressed intervals, port 0 slave and port 1 master
  task automatic configure(int i);
    logic [31:0] data;
    apb_expect(i, ID, `ATW_ID_VALUE, "ID");
    apb_read(i, PARAMS, data);
    if (data[3:0] != NP || data[7:4] != ND) inst[i].error($sformatf("PARAMS reads %h", data));
    apb_write(i, CLOCK_ID_LO, inst[i].clock_id[31:0]);
    apb_write(i, CLOCK_ID_HI, inst[i].clock_id[63:32]);
    inst[i].clock_id_written = 1;

    for (int p = 0; p < 2; p++) begin
      apb_write(i, PORT_REG(p, TX_SRC_MAC_LO), {inst[i].clock_id[31:24], 8'(i), 8'h10, 8'(p)});
      apb_write(i, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
      apb_write(i, PORT_REG(p, ASYMMETRY), 32'(inst[i].asymmetry[p]));
    end

    // Peer delay
    apb_write(i, PD_INTERVAL, PDELAY_CYCLES);
    apb_write(i, PD_LOG_INTERVAL, 32'(8'(LOG_PDELAY)));
    apb_write(i, PD_TIMEOUT, PDELAY_CYCLES / 2);

    // Sync and Announce of domain 0
    apb_write(i, SYNC_INTERVAL(0), SYNC_CYCLES);
    apb_write(i, SYNC_LOG_INTERVAL(0), 32'(8'(LOG_SYNC)));
    apb_write(i, SYNC_RECEIPT_TIMEOUT(0), 3 * SYNC_CYCLES);
    apb_write(i, ANN_INTERVAL(0), ANNOUNCE_CYCLES);
    apb_write(i, ANN_LOG_INTERVAL(0), 32'(8'(LOG_ANNOUNCE)));
    apb_write(i, ANN_RECEIPT_TIMEOUT(0), 3 * ANNOUNCE_CYCLES);
    apb_write(i, PORT_ROLE(0), (ROLE_SLAVE << 0) | (ROLE_MASTER << 2));

    apb_write(i, DOM_CFG(0), dom_cfg_value(1, 0));
    apb_expect(i, DOM_CFG(0), dom_cfg_value(1, 0), "DOM_CFG(0)");
  endtask

  // Poll PD_STATUS of a port of instance 0 until asCapable, 40 reads at most
  task automatic wait_capable(int p, real poll_ns, string label);
    logic [31:0] status;
    for (int n = 0; n < 40; n++) begin
      apb_read(0, PD_STATUS(p), status);
      if (status[0]) break;
      wait_ns(poll_ns);
    end
    $display("%s: port %0d PD_STATUS %h", label, p, status);
    if (!status[0]) inst[0].error($sformatf("%s: port %0d never became asCapable", label, p));
  endtask

  // Compare the published peer delay results with the model
  task automatic check_pdelay_registers(int i, int p);
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] ratio;
    logic [31:0] status;
    atw_ivl_t mld;
    bit found;
    apb_read(i, MEAN_LINK_DELAY_LO(p), low);
    apb_read(i, MEAN_LINK_DELAY_HI(p), high);
    apb_read(i, NRR(p), ratio);
    apb_read(i, PD_STATUS(p), status);
    mld = {high, low};
    begin
      logic [31:0] count[6];
      apb_read(i, PD_PORT(p, 'h10), count[0]);
      apb_read(i, PD_PORT(p, 'h14), count[1]);
      apb_read(i, PD_PORT(p, 'h18), count[2]);
      apb_read(i, PD_PORT(p, 'h1C), count[3]);
      apb_read(i, PD_PORT(p, 'h24), count[4]);
      apb_read(i, PD_PORT(p, 'h28), count[5]);
      $display("pdelay: inst%0d port %0d TX_REQ %0d RX_RESP %0d RX_RESP_FU %0d LOST %0d RX_REQ %0d TX_RESP %0d",
               i, p, count[0], count[1], count[2], count[3], count[4], count[5]);
    end
    found = 0;
    foreach (inst[i].pd_hist[p][k]) begin
      atw_ivl_t diff;
      int ratio_diff;
      diff = mld - inst[i].pd_hist[p][k].mld;
      ratio_diff = int'(ratio) - inst[i].pd_hist[p][k].nrr_eps;
      if (diff >= -TOLERANCE_LSB && diff <= TOLERANCE_LSB && ratio_diff >= -1 && ratio_diff <= 1) found = 1;
    end
    $display("pdelay: inst%0d port %0d meanLinkDelay %0.4f ns (model %0.4f), NRR %0d (model %0d, %0.3f ppm), status %h",
             i, p, real'(mld) / 65536.0, real'(inst[i].pd_model[p].delay) / 65536.0, int'(ratio),
             inst[i].pd_model[p].eps, real'(int'(ratio)) / 2.0 ** 41 * 1.0e6, status);
    if (!found) inst[i].error($sformatf("port %0d peer delay registers differ from the model", p));
    if (status[0] !== 1'b1) inst[i].error($sformatf("port %0d not asCapable", p));
  endtask

  // Write PD_DELAY_THRESH and compare asCapable of ports 0 and 1 with the link delays of the model
  task automatic check_delay_thresh(int thresh_ns);
    logic [31:0] status;
    apb_write(0, PD_DELAY_THRESH, 32'(thresh_ns));
    wait_cycles(0, 4);
    for (int p = 0; p < 2; p++) begin
      apb_read(0, PD_STATUS(p), status);
      $display("pdelay: PD_DELAY_THRESH %0d ns, port %0d link %0.1f ns, asCapable %0d", thresh_ns, p,
               link[p].mean_ns, status[0]);
      if (status[0] !== (link[p].mean_ns <= real'(thresh_ns))) begin
        inst[0].error($sformatf("port %0d asCapable %0d with a %0.1f ns link and PD_DELAY_THRESH %0d ns",
                                p, status[0], link[p].mean_ns, thresh_ns));
      end
    end
  endtask

  // Grandmaster, count instances, link partner, all links up at 1 Gb/s
  task automatic build_line(int count, real mean_ns);
    gm = new("gm", 64'h00_1B_19_FF_FE_00_00_A0);
    partner = new("partner", 64'h00_1B_19_FF_FE_00_00_B0);
    gm.sync_interval_ns = SYNC_NS;
    gm.announce_interval_ns = ANNOUNCE_NS;
    gm.log_sync = 8'(LOG_SYNC);
    gm.log_announce = 8'(LOG_ANNOUNCE);
    partner.pdelay_interval_ns = PDELAY_NS;
    gm.pdelay_interval_ns = PDELAY_NS;
    gm.initiate_pdelay = 1;
    for (int l = 0; l <= count; l++) begin
      link[l] = new($sformatf("link%0d", l));
      link[l].set_delay(mean_ns, 0.0);
    end

    // Head
    gm.tx_wire = link[0].down;
    gm.rx_wire = link[0].up;
    link[0].up.to_model = 1;
    gm.link_mean_ns = mean_ns;

    // Instances
    for (int i = 0; i < count; i++) begin
      inst[i].gm = gm;
      inst[i].rx_wire[0] = link[i].down;
      inst[i].tx_wire[0] = link[i].up;
      inst[i].tx_wire[1] = link[i+1].down;
      inst[i].rx_wire[1] = link[i+1].up;
      inst[i].link_up[0] = 1;
      inst[i].link_up[1] = 1;
      inst[i].master_port[1] = 1;
      inst[i].slave_port = 0;
    end

    // Tail
    link[count].down.to_model = 1;
    partner.rx_wire = link[count].down;
    partner.tx_wire = link[count].up;
    partner.link_mean_ns = mean_ns;
  endtask

  // Delay noise on every link of the line, which raises each mean delay by half the noise
  function automatic void set_line_pdv(int count, real mean_ns, real pdv_ns);
    for (int l = 0; l <= count; l++) link[l].set_pdv(pdv_ns);
    gm.link_mean_ns = mean_ns + pdv_ns / 2.0;
    partner.link_mean_ns = mean_ns + pdv_ns / 2.0;
    gm.pd_tolerance_ns += pdv_ns;
    partner.pd_tolerance_ns += pdv_ns;
  endfunction

  // Drift range that keeps every oscillator within 10 ppm of its start over a run
  function automatic real drift_for_run(int intervals, real drift_max);
    real drift;
    drift = 10.0 / (real'(intervals) * SYNC_NS * 1.0e-9);
    return (drift > drift_max) ? drift_max : drift;
  endfunction

  function automatic int total_errors(int count);
    int sum;
    sum = failures;
    for (int i = 0; i < count; i++) sum += inst[i].total_errors();
    if (gm != null) sum += gm.errors;
    if (partner != null) sum += partner.errors;
    foreach (peer[j]) if (peer[j] != null) sum += peer[j].errors;
    return sum;
  endfunction

  // Print the protocol status of an instance
  task automatic dump_status(int i);
    logic [31:0] value[12];
    apb_read(i, PD_STATUS(0), value[0]);
    apb_read(i, PD_STATUS(1), value[1]);
    apb_read(i, ROLE_STATUS(0), value[2]);
    apb_read(i, SYNC_RX_SYNC(0), value[3]);
    apb_read(i, SYNC_RX_FU(0), value[4]);
    apb_read(i, SYNC_DISCARD_STALE(0), value[5]);
    apb_read(i, SYNC_FU_NO_MATCH(0), value[6]);
    apb_read(i, SYNC_RECEIPT_TIMEOUTS(0), value[7]);
    apb_read(i, SYNC_SLAVE_PORT(0), value[8]);
    apb_read(i, SERVO_STATUS(0), value[9]);
    apb_read(i, SERVO_SAMPLES(0), value[10]);
    apb_read(i, SERVO_STEPS(0), value[11]);
    for (int p = 0; p < 2; p++) begin
      logic [31:0] rx[14];
      longint unsigned verdicts;
      // Read the counters that count a frame last first. A read sees one
      // counter only, so in this order frames that end between the reads
      // can raise RX_PTP and RX_FRAMES but never put them below the others.
      for (int k = 13; k >= 0; k--) apb_read(i, PORT_REG(p, 4 * k), rx[k]);
      verdicts = 0;
      for (int k = 2; k <= 10; k++) verdicts += rx[k];
      if (rx[0] < rx[1] || rx[1] < verdicts)
        inst[i].error($sformatf("port %0d read RX_FRAMES %0d, RX_PTP %0d, RX_GOOD plus errors %0d, not in falling order",
                                p, rx[0], rx[1], verdicts));
      $display("inst%0d port %0d RX_FRAMES %0d RX_PTP %0d RX_GOOD %0d errors fcs %0d trunc %0d version %0d type %0d length %0d domain %0d sdo %0d reserved %0d drops %0d/%0d/%0d",
               i, p, rx[0], rx[1], rx[2], rx[3], rx[4], rx[5], rx[6], rx[7], rx[8], rx[9], rx[10],
               rx[11], rx[12], rx[13]);
    end
    $display("inst%0d status: PD_STATUS %h %h, ROLE_STATUS %h, sync rx %0d/%0d stale %0d no-match %0d timeouts %0d SLAVE_PORT %h, servo STATUS %h samples %0d steps %0d",
             i, value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7],
             value[8], value[9], value[10], value[11]);
  endtask

  task automatic finish(int count);
    int errors;
    for (int i = 0; i < count; i++) begin
      dump_status(i);
      inst[i].report();
      inst[i].close_pcap();
    end
    if (gm != null) $display("gm: %0d Syncs sent, %0d bad frames sent", gm.syncs_sent, gm.bad_sent);
    if (partner != null) $display("partner: %0d Syncs, %0d Follow_Ups, %0d responder checks",
                                  partner.syncs_seen, partner.follow_ups_seen, partner.pd_checked);
    $display("simulated %0.3f ms", now_ns() / 1.0e6);
    errors = total_errors(count);
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("TEST PASSED");
    $finish;
  endtask

  // ------------------------------------------------------------------
  // Traffic helpers

  // Random non-PTP frames from a model node at the given wire
  task automatic send_noise(atw_wire target, int count, int max_length);
    real depart;
    for (int n = 0; n < count; n++) begin
      atw_bytes_t body;
      atw_node sender;
      atw_put(body, 48'hFF_FF_FF_FF_FF_FF, 6);
      atw_put(body, 48'h02_00_00_00_CC_00 | 48'(n), 6);
      atw_put(body, 16'h0800, 2);
      repeat ($urandom_range(max_length - 18, 46)) body.push_back(8'($urandom));
      sender = new("noise", 64'h0);
      sender.tx_wire = target;
      sender.send_raw(atw_fcs_append(body), 0, 0.0, depart);
      wait_ns(real'($urandom_range(3000, 200)));
    end
  endtask

  task automatic mac_traffic(int i, int p, int count, int max_length);
    for (int n = 0; n < count; n++) begin
      inst[i].mac_send(p, inst[i].mac_data_frame(p, $urandom_range(max_length, 64), n));
    end
  endtask

  // Background MAC frames on one port until the given time
  task automatic background_traffic(int i, int p, real until_ns);
    int serial;
    serial = 0;
    while (now_ns() < until_ns) begin
      if (inst[i].mac_queue[p].size() < 2) begin
        inst[i].mac_send(p, inst[i].mac_data_frame(p, $urandom_range(TRAFFIC_FRAME_MAX, 64), serial));
        serial++;
      end
      wait_ns(real'($urandom_range(40000, 10000)));
    end
  endtask

  // Start background MAC frames on both ports of every instance
  task automatic start_line_traffic(int count, real until_ns);
    for (int i = 0; i < count; i++) begin
      for (int p = 0; p < 2; p++) begin
        fork
          automatic int index = i;
          automatic int port = p;
          background_traffic(index, port, until_ns);
        join_none
      end
    end
  endtask

  task automatic wait_mac_idle(int i, int p, real timeout_ns);
    real limit;
    limit = now_ns() + timeout_ns;
    while ((inst[i].mac_queue[p].size() > 0 || inst[i].mac_active[p] != null) && now_ns() < limit) begin
      wait_cycles(i, 64);
    end
  endtask

  // ------------------------------------------------------------------
  // Tests

  // MAC RX repeats PHY RX 6 cycles later and MAC TX reaches the PHY unchanged
  task automatic test_passthrough();
    atw_node source[2];
    start_watchdog(400_000);
    hops = 1;
    build_line(1, 80.0);
    gm.enabled = 0;
    power_up(1);
    configure(0);
    for (int speed = 1; speed >= 0; speed--) begin
      $display("passthrough: %s", speed ? "1 Gb/s" : "100 Mb/s");
      for (int p = 0; p < 2; p++) begin
        inst[0].speed_1g[p] = speed;
        link[p].set_speed(speed);
      end
      wait_cycles(0, 50);
      fork
        send_noise(link[0].down, speed ? 60 : 12, speed ? 1518 : 400);
        send_noise(link[1].up, speed ? 60 : 12, speed ? 1518 : 400);
        mac_traffic(0, 0, speed ? 40 : 8, speed ? 1518 : 300);
        mac_traffic(0, 1, speed ? 40 : 8, speed ? 1518 : 300);
      join
      wait_mac_idle(0, 0, 2.0e6);
      wait_mac_idle(0, 1, 2.0e6);
      wait_ns(50000.0);
    end
    for (int p = 0; p < 2; p++) begin
      if (inst[0].ts_checked[p] < 10) inst[0].error($sformatf("port %0d: only %0d ingress timestamps checked", p, inst[0].ts_checked[p]));
      if (inst[0].mac_frames_checked[p] < 40) inst[0].error($sformatf("port %0d: only %0d MAC TX frames seen at PHY TX", p, inst[0].mac_frames_checked[p]));
    end
    finish(1);
  endtask

  // Peer delay against neighbours at +/-100 ppm on both ports
  task automatic test_pdelay();
    start_watchdog(2_500_000);
    build_line(1, 120.0);
    gm.enabled = 0;
    gm.initiate_pdelay = 1;
    gm.osc.set_freq_ppm(100.0);
    partner.osc.set_freq_ppm(-100.0);
    set_oscillator(inst[0].osc, 20.0, 0.0);
    link[0].set_delay(120.0, 0.0);
    link[1].set_delay(350.0, 0.0);
    gm.link_mean_ns = 120.0;
    partner.link_mean_ns = 350.0;
    power_up(1);
    configure(0);
    gm.run();
    partner.run();

    // Wait two rate windows of PD_NRR_WINDOW exchanges, then check twice
    wait_ns(10.0 * PDELAY_NS);
    for (int p = 0; p < 2; p++) begin
      if (inst[0].pd_hist[p].size() == 0) begin
        inst[0].error($sformatf("port %0d completed no peer delay exchange as initiator", p));
      end
    end
    for (int p = 0; p < 2; p++) check_pdelay_registers(0, p);
    wait_ns(3.3 * PDELAY_NS);
    for (int p = 0; p < 2; p++) check_pdelay_registers(0, p);

    // Put the meanLinkDelay threshold between the two links, then back above both
    check_delay_thresh(200);
    check_delay_thresh(800);
    if (gm.pd_checked == 0 || partner.pd_checked == 0) begin
      failures++;
      $display("ERROR: DUT responder answered no exchange completely (gm %0d, partner %0d)",
               gm.pd_checked, partner.pd_checked);
    end
    finish(1);
  endtask

  // Two-step relay from port 0 to port 1 with faults on the upstream link
  task automatic test_relay();
    start_watchdog(3_000_000);
    build_line(1, 100.0);
    gm.osc.set_freq_ppm(40.0);
    set_oscillator(inst[0].osc, 100.0, 0.0);
    power_up(1);
    configure(0);
    gm.run();
    partner.run();
    wait_ns(25.0 * SYNC_NS);
    $display("relay: clean, %0d checked", inst[0].relay_checked);

    // Inject each fault, which takes the next frames of the grandmaster, and leave clean intervals after it
    gm.inject(FAULT_DUPLICATE, 3);
    wait_ns(6.0 * SYNC_NS);
    gm.inject(FAULT_FU_LATE, 2);
    wait_ns(6.0 * SYNC_NS);
    gm.inject(FAULT_FCS, 2);
    wait_ns(4.0 * SYNC_NS);
    gm.inject(FAULT_TRUNCATE, 2);
    wait_ns(6.0 * SYNC_NS);
    $display("relay: after the faults, %0d checked", inst[0].relay_checked);
    foreach (gm.poisoned[k]) inst[0].poisoned.push_back(gm.poisoned[k]);
    if (inst[0].relay_checked < 20) inst[0].error($sformatf("only %0d relayed Follow_Ups checked", inst[0].relay_checked));
    finish(1);
  endtask

  // Wait until the servo of every instance is locked, polling every 2 Syncs
  task automatic wait_lock(int count, int max_syncs, output bit locked);
    logic [31:0] status;
    int waited;
    waited = 0;
    locked = 0;
    while (!locked && waited < max_syncs) begin
      wait_ns(2.0 * SYNC_NS);
      waited += 2;
      locked = 1;
      for (int i = 0; i < count; i++) begin
        apb_read(i, SERVO_STATUS(0), status);
        if (status[1:0] != `ATW_SERVO_LOCKED) locked = 0;
      end
    end
    for (int i = 0; i < count; i++) begin
      apb_read(i, SERVO_STATUS(0), status);
      $display("lock: hop %0d servo STATUS %h after %0d Syncs, time error %0.2f ns", i + 1, status,
               waited, inst[i].te_last);
      if (status[1:0] != `ATW_SERVO_LOCKED) begin
        inst[i].error($sformatf("servo not locked after %0d Syncs", waited));
      end
    end
  endtask

  // Acquire from reset against a grandmaster on the PTP timescale
  task automatic test_servo_acquire();
    bit locked;
    start_watchdog(5_000_000);
    build_line(1, 100.0);
    gm.set_timescale(PTP_EPOCH_SEC + 48'($urandom_range(1_000_000)), real'($urandom_range(999_999_999)));
    gm.osc.set_freq_ppm(-30.0);
    set_oscillator(inst[0].osc, 100.0, 0.0);
    inst[0].steps_allowed[0] = 100;
    power_up(1);
    configure(0);
    gm.run();
    partner.run();
    wait_lock(1, 300, locked);
    if (!locked) finish(1);
    wait_ns(20.0 * SYNC_NS);
    inst[0].steps_allowed[0] = inst[0].steps_seen[0];
    inst[0].start_te(15.0);
    wait_ns(50.0 * SYNC_NS);
    $display("servo_acquire: max|TE| %0.2f ns over 50 Syncs (%0d samples)", inst[0].te_max, inst[0].te_samples);
    if (inst[0].te_samples == 0) inst[0].error("no time error samples");
    finish(1);
  endtask

  // Grandmaster feeding a line of instances, optionally with link-delay noise
  // (+PDV_NS=<n>) and background MAC traffic (+TRAFFIC) on every hop
  task automatic test_chain();
    bit locked;
    int measure_syncs;
    int measured;
    int pdv_ns;
    bit traffic;
    int run_intervals;
    longint watchdog;
    real drift;
    int mac_start[MAX_HOPS][2];
    if (!$value$plusargs("CHAIN_SYNCS=%d", measure_syncs)) measure_syncs = 100;
    if (!$value$plusargs("PDV_NS=%d", pdv_ns)) pdv_ns = 0;
    traffic = $test$plusargs("TRAFFIC");
    if (pdv_ns < 0) fail($sformatf("+PDV_NS=%0d is negative", pdv_ns));

    // Give a long measurement its own watchdog and drift range, which stay at
    // 5,000,000 cycles and 100 ppm/s up to the 420 intervals of a default run
    run_intervals = 300 + 20 + measure_syncs;
    watchdog = longint'(run_intervals + 90) * SYNC_CYCLES;
    start_watchdog((watchdog > 5_000_000) ? watchdog : 5_000_000);
    drift = drift_for_run(run_intervals, 100.0);

    build_line(hops, 100.0);
    if (pdv_ns > 0) set_line_pdv(hops, 100.0, real'(pdv_ns));
    gm.set_timescale(PTP_EPOCH_SEC, real'($urandom_range(999_999_999)));
    set_oscillator(gm.osc, 90.0, drift);
    set_oscillator(partner.osc, 90.0, drift);
    for (int i = 0; i < hops; i++) begin
      set_oscillator(inst[i].osc, 90.0, drift);
      inst[i].steps_allowed[0] = 100;
      $display("chain: hop %0d oscillator %0.2f ppm, drift %0.2f ppm/s", i + 1, inst[i].osc.ppm,
               inst[i].osc.drift);
    end
    if (pdv_ns > 0 || traffic) begin
      $display("chain: link-delay noise %0d ns on %0d links, background MAC traffic %s", pdv_ns, hops + 1,
               traffic ? "on both ports of every hop" : "off");
    end
    power_up(hops);
    for (int i = 0; i < hops; i++) configure(i);
    if (traffic) start_line_traffic(hops, now_ns() + real'(run_intervals + 10) * SYNC_NS);
    gm.run();
    partner.run();
    wait_lock(hops, 300, locked);
    if (!locked) finish(hops);
    wait_ns(20.0 * SYNC_NS);
    for (int i = 0; i < hops; i++) begin
      inst[i].steps_allowed[0] = inst[i].steps_seen[0];
      inst[i].start_te(15.0 * real'(i + 1));
      for (int p = 0; p < 2; p++) mac_start[i][p] = inst[i].mac_frames_checked[p];
    end

    // Print the figures so far after every 100 intervals of a longer measurement
    measured = 0;
    while (measured < measure_syncs) begin
      int length;
      string figures;
      length = (measure_syncs - measured < 100) ? measure_syncs - measured : 100;
      wait_ns(real'(length) * SYNC_NS);
      measured += length;
      if (measured < measure_syncs) begin
        figures = "";
        for (int i = 0; i < hops; i++) figures = {figures, $sformatf(" %0.2f", inst[i].te_max)};
        $display("chain: %0d of %0d Sync intervals, max|TE| so far at hops 1 to %0d%s ns", measured,
                 measure_syncs, hops, figures);
        $fflush();
      end
    end
    for (int i = 0; i < hops; i++) begin
      $display("chain: hop %0d domain 0 max|TE| %0.2f ns over %0d Syncs (limit %0.1f ns, %0d samples, mean %0.2f ns)",
               i + 1, inst[i].te_max, measure_syncs, 15.0 * real'(i + 1), inst[i].te_samples,
               (inst[i].te_samples > 0) ? inst[i].te_sum / real'(inst[i].te_samples) : 0.0);
      if (inst[i].te_samples == 0) inst[i].error("no time error samples");

      // Check that the traffic went on through the measurement
      if (traffic) begin
        $display("chain: hop %0d MAC frames checked at PHY TX during the measurement %0d/%0d", i + 1,
                 inst[i].mac_frames_checked[0] - mac_start[i][0], inst[i].mac_frames_checked[1] - mac_start[i][1]);
        for (int p = 0; p < 2; p++) begin
          if (inst[i].mac_frames_checked[p] - mac_start[i][p] < measure_syncs) begin
            inst[i].error($sformatf("port %0d: only %0d background MAC frames reached the PHY in %0d Sync intervals",
                                    p, inst[i].mac_frames_checked[p] - mac_start[i][p], measure_syncs));
          end
        end
      end
    end
    finish(hops);
  endtask

  // Each reset alone in mid-traffic, then an access and a frame at once
  task automatic test_resets();
    logic [31:0] data;
    start_watchdog(3_000_000);
    build_line(1, 100.0);
    power_up(1);
    configure(0);
    gm.run();
    partner.run();
    wait_ns(10.0 * SYNC_NS);

    // Core reset
    $display("resets: core");
    mac_traffic(0, 1, 20, 1518);
    wait_ns(20000.0);
    foreach (inst[0].mac_expect[1][k]) inst[0].mac_expect[1][k].may_cut = 1;
    foreach (inst[0].mac_queue[1][k]) inst[0].mac_queue[1][k].may_cut = 1;
    if (inst[0].mac_active[1] != null) inst[0].mac_active[1].may_cut = 1;
    inst[0].set_reset(0);
    inst[0].mac_queue[1].delete();
    wait_cycles(0, 5);

    // Queue an access and a MAC frame so both start in the first cycle out of reset
    mac_traffic(0, 1, 2, 200);
    fork
      apb_expect(0, ID, `ATW_ID_VALUE, "ID in the first cycle after core reset");
    join_none
    inst[0].release_request = 1;
    wait_cycles(0, 20);
    configure(0);
    wait_ns(10.0 * SYNC_NS);

    // Port reset by register inside a PHY TX frame
    $display("resets: port 1 by PORT_RESET inside a PHY TX frame");
    inst[0].mac_send(1, inst[0].mac_data_frame(1, 1500, 900));
    inst[0].mac_queue[1][0].may_cut = 1;
    wait_ns(3000.0);
    inst[0].port_reset[1] = 1;
    apb_write(0, PORT_RESET, 32'h2);
    wait_cycles(0, 8);
    apb_write(0, PORT_RESET, 32'h0);
    inst[0].port_reset[1] = 0;
    mac_traffic(0, 1, 4, 300);
    apb_expect(0, SCRATCH, 32'h0, "SCRATCH after port reset");
    wait_ns(10.0 * SYNC_NS);

    // Port reset by link down
    $display("resets: port 1 link down");
    inst[0].link_up[1] = 0;
    wait_cycles(0, 30);
    inst[0].link_up[1] = 1;
    apb_write(0, SCRATCH, 32'hA5A5_0001);
    apb_expect(0, SCRATCH, 32'hA5A5_0001, "SCRATCH after link down");
    wait_ns(10.0 * SYNC_NS);

    // Domain reset
    $display("resets: domain 0");
    apb_write(0, DOM_RESET, 32'h1);
    wait_cycles(0, 8);
    apb_write(0, DOM_RESET, 32'h0);
    apb_expect(0, DOM_CFG(0), dom_cfg_value(1, 0), "DOM_CFG(0) after domain reset");
    wait_ns(20.0 * SYNC_NS);
    if (inst[0].tx_err_frames[1] == 0) inst[0].error("no PHY TX frame was ended with err by the port reset");
    finish(1);
  endtask

  // Speed change of the relay's master port under traffic
  task automatic test_speed_change();
    start_watchdog(4_000_000);
    build_line(1, 100.0);
    power_up(1);
    configure(0);
    gm.run();
    partner.run();
    wait_ns(20.0 * SYNC_NS);
    for (int round = 0; round < 2; round++) begin
      bit speed;
      speed = (round == 0) ? 0 : 1;
      $display("speed_change: port 1 to %s", speed ? "1 Gb/s" : "100 Mb/s");
      mac_traffic(0, 1, 10, 600);
      wait_ns(5000.0);
      inst[0].speed_1g[1] = speed;
      link[1].set_speed(speed);
      wait_ns(25.0 * SYNC_NS);
      $display("speed_change: %0d relayed Follow_Ups checked", inst[0].relay_checked);
    end
    if (inst[0].relay_checked < 10) inst[0].error($sformatf("only %0d relayed Follow_Ups checked", inst[0].relay_checked));
    finish(1);
  endtask

  // Models alone: grandmaster and link partner measure each other
  task automatic test_models();
    atw_link direct;
    start_watchdog(2_000_000);
    gm = new("gm", 64'h00_1B_19_FF_FE_00_00_A0);
    partner = new("partner", 64'h00_1B_19_FF_FE_00_00_B0);
    direct = new("direct");
    direct.set_delay(250.0, 0.0);
    direct.down.to_model = 1;
    direct.up.to_model = 1;
    gm.tx_wire = direct.down;
    partner.rx_wire = direct.down;
    partner.tx_wire = direct.up;
    gm.rx_wire = direct.up;
    gm.link_mean_ns = 250.0;
    partner.link_mean_ns = 250.0;
    gm.initiate_pdelay = 1;
    gm.pdelay_interval_ns = PDELAY_NS;
    partner.pdelay_interval_ns = PDELAY_NS;
    partner.one_step_resp = 1;
    gm.sync_interval_ns = SYNC_NS;
    gm.osc.set_freq_ppm(100.0);
    partner.osc.set_freq_ppm(-100.0);
    gm.run();
    partner.run();
    wait_ns(20.0 * PDELAY_NS);
    if (gm.pd_checked < 10 || partner.pd_checked < 10) begin
      failures++;
      $display("ERROR: models checked %0d and %0d exchanges", gm.pd_checked, partner.pd_checked);
    end
    if (partner.syncs_seen < 100 || partner.follow_ups_seen != partner.syncs_seen) begin
      failures++;
      $display("ERROR: partner saw %0d Syncs and %0d Follow_Ups", partner.syncs_seen, partner.follow_ups_seen);
    end
    finish(0);
  endtask

  // Tests kept in their own files
  `include "tests/corpus_test.sv"
  `include "tests/announce_trace_test.sv"
  `include "tests/asymmetry_test.sv"
  `include "tests/neighbour_restart_test.sv"
  `include "tests/pdelay_flood_test.sv"
  `include "tests/pdelay_outlier_test.sv"
  `include "tests/step_pending_test.sv"
  `include "tests/two_domains_test.sv"
  `include "tests/two_responders_test.sv"
  `include "tests/pdelay_select_test.sv"
  `include "tests/pdelay_one_step_test.sv"
  `include "tests/monio_common.sv"
  `include "tests/liar_test.sv"
  `include "tests/mon_test.sv"
  `include "tests/io_out_test.sv"
  `include "tests/io_event_test.sv"
  `include "tests/gate_test.sv"
  `include "tests/onestep_chain_test.sv"
  // Probes design internals, which a netlist does not have
`ifndef ATW_TB_GATE
  `include "tests/one_step_sync_test.sv"
`endif
  `include "tests/tc_transit_test.sv"
  `include "tests/onestep_rollover_test.sv"
  `include "tests/tx_backpressure_test.sv"
  `include "tests/robust_monitor.sv"
  `include "tests/storm_test.sv"
  `include "tests/chain_4d_test.sv"
  `include "tests/servo_corners_test.sv"
  `include "tests/model_findings_test.sv"
  `include "tests/bmca_top_test.sv"
  `include "tests/sizes_test.sv"
  `include "tests/fifo_full_test.sv"
  `include "tests/service_flood_test.sv"
  `include "tests/pdelay_resp_timing_test.sv"
  `include "tests/desc_fill_test.sv"
  `include "tests/tx_body_hold_test.sv"
  `include "tests/release_common.sv"
  `include "tests/records_reset_test.sv"
  `include "tests/counter_flush_test.sv"
  `include "tests/receipt_deadline_test.sv"
  `include "tests/same_cycle_sof_test.sv"
  `include "tests/egress_commit_test.sv"
  `include "tests/apb_reset_test.sv"
  `include "tests/latch_reset_test.sv"
  `include "tests/step_wrap_common.sv"
  `include "tests/step_wrap_test.sv"
  `include "tests/step_wrap_desc_test.sv"
  `include "tests/tx_gap_test.sv"
  `include "tests/port_reset_sof_test.sv"
  `include "tests/core_reset_streams_test.sv"
  // Probes design internals, which a netlist does not have
`ifndef ATW_TB_GATE
  `include "tests/reset_sweep_test.sv"
`endif
  `include "tests/pdelay_negative_test.sv"
  `include "tests/trace_port_reset_test.sv"
  `include "tests/tsu_core_reset_test.sv"
  `include "tests/pdelay_enable_test.sv"
  `include "tests/powerup_streams_test.sv"
  // Probes design internals, which a netlist does not have
`ifndef ATW_TB_GATE
  `include "tests/bmca_short_reset_test.sv"
`endif
  `include "tests/rx_sof_cut_test.sv"

  // ------------------------------------------------------------------
  // Test selection

  // Run each test in a process of its own, so that each compiles into a function of its own
  bit test_go;
  bit test_started;

`define ATW_RUN_TEST(name, body) \
  initial begin \
    wait (test_go); \
    if (test_name == name) begin \
      test_started = 1'b1; \
      body(); \
    end \
  end

  `ATW_RUN_TEST("passthrough", test_passthrough)
  `ATW_RUN_TEST("pdelay", test_pdelay)
  `ATW_RUN_TEST("relay", test_relay)
  `ATW_RUN_TEST("servo_acquire", test_servo_acquire)
  `ATW_RUN_TEST("resets", test_resets)
  `ATW_RUN_TEST("trace_large", test_trace_large)
  `ATW_RUN_TEST("fifo_brim", test_fifo_brim)
  `ATW_RUN_TEST("fifo_full", test_fifo_full)
  `ATW_RUN_TEST("desc_fill", test_desc_fill)
  `ATW_RUN_TEST("gate", test_gate)
  `ATW_RUN_TEST("same_cycle_sof", test_same_cycle_sof)
  `ATW_RUN_TEST("tx_gap", test_tx_gap)
  `ATW_RUN_TEST("pdelay_enable", test_pdelay_enable)
  `ATW_RUN_TEST("powerup_streams", test_powerup_streams)

  // A build for the size tests alone (ATW_TB_SIZES) leaves the others out,
  // so that their code is not compiled
`ifndef ATW_TB_SIZES
  `ATW_RUN_TEST("chain", test_chain)
  `ATW_RUN_TEST("speed_change", test_speed_change)
  `ATW_RUN_TEST("models", test_models)
  `ATW_RUN_TEST("corpus", test_corpus)
  `ATW_RUN_TEST("announce_trace", test_announce_trace)
  `ATW_RUN_TEST("asymmetry", test_asymmetry)
  `ATW_RUN_TEST("neighbour_restart", test_neighbour_restart)
  `ATW_RUN_TEST("pdelay_flood", test_pdelay_flood)
  `ATW_RUN_TEST("pdelay_outlier", test_pdelay_outlier)
  `ATW_RUN_TEST("step_pending", test_step_pending)
  `ATW_RUN_TEST("two_domains", test_two_domains)
  `ATW_RUN_TEST("two_responders", test_two_responders)
  `ATW_RUN_TEST("pdelay_select", test_pdelay_select)
  `ATW_RUN_TEST("pdelay_one_step", test_pdelay_one_step)
  `ATW_RUN_TEST("liar", test_liar)
  `ATW_RUN_TEST("mon", test_mon)
  `ATW_RUN_TEST("io_out", test_io_out)
  `ATW_RUN_TEST("io_event", test_io_event)
  `ATW_RUN_TEST("onestep_chain", test_onestep_chain)
`ifndef ATW_TB_GATE
  `ATW_RUN_TEST("one_step_sync", test_one_step_sync)
`endif
  `ATW_RUN_TEST("mixed_chain", test_mixed_chain)
  `ATW_RUN_TEST("tc_transit", test_tc_transit)
  `ATW_RUN_TEST("onestep_rollover", test_onestep_rollover)
  `ATW_RUN_TEST("tx_backpressure", test_tx_backpressure)
  `ATW_RUN_TEST("storm", test_storm)
  `ATW_RUN_TEST("chain_4d", test_chain_4d)
  `ATW_RUN_TEST("holdover", test_holdover)
  `ATW_RUN_TEST("freq_step", test_freq_step)
  `ATW_RUN_TEST("fu_late", test_fu_late)
  `ATW_RUN_TEST("restart_mid_pair", test_restart_mid_pair)
  `ATW_RUN_TEST("pdelay_repeat", test_pdelay_repeat)
  `ATW_RUN_TEST("bmca_line", test_bmca_line)
  `ATW_RUN_TEST("bmca_rogue", test_bmca_rogue)
  `ATW_RUN_TEST("bmca_external", test_bmca_external)
`ifndef ATW_TB_GATE
  `ATW_RUN_TEST("bmca_short_reset", test_bmca_short_reset)
`endif
  `ATW_RUN_TEST("service_flood", test_service_flood)
  `ATW_RUN_TEST("pdelay_resp_timing", test_pdelay_resp_timing)
  `ATW_RUN_TEST("tx_body_hold", test_tx_body_hold)
  `ATW_RUN_TEST("records_reset", test_records_reset)
  `ATW_RUN_TEST("counter_flush", test_counter_flush)
  `ATW_RUN_TEST("receipt_deadline", test_receipt_deadline)
  `ATW_RUN_TEST("egress_commit", test_egress_commit)
  `ATW_RUN_TEST("apb_reset", test_apb_reset)
  `ATW_RUN_TEST("latch_reset", test_latch_reset)
  `ATW_RUN_TEST("step_wrap", test_step_wrap)
  `ATW_RUN_TEST("step_wrap_desc", test_step_wrap_desc)
  `ATW_RUN_TEST("port_reset_sof", test_port_reset_sof)
  `ATW_RUN_TEST("core_reset_streams", test_core_reset_streams)
`ifndef ATW_TB_GATE
  `ATW_RUN_TEST("reset_sweep", test_reset_sweep)
`endif
  `ATW_RUN_TEST("pdelay_negative", test_pdelay_negative)
  `ATW_RUN_TEST("trace_port_reset", test_trace_port_reset)
  `ATW_RUN_TEST("tsu_core_reset", test_tsu_core_reset)
  `ATW_RUN_TEST("rx_sof_cut", test_rx_sof_cut)
`endif


  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "passthrough";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("HOPS=%d", hops)) hops = (MAX_HOPS < 2) ? MAX_HOPS : 2;
    if (!$value$plusargs("PCAP_DIR=%s", build_dir)) build_dir = "build/dvtop/pcap";
    failures = 0;
    gm = null;
    partner = null;
    foreach (peer[j]) peer[j] = null;
    void'($urandom(seed));
    #1ps;
    foreach (inst[i]) inst[i].build_dir = build_dir;
    $display("tb_top: test %s, seed %0d, hops %0d", test_name, seed, hops);
    test_go = 1'b1;
    #1ps;
    if (!test_started) fail($sformatf("unknown test %s", test_name));
    if (hops < 1 || hops > MAX_HOPS) fail($sformatf("%0d hops asked, this build has %0d instances", hops, MAX_HOPS));
  end

endmodule
