// Bus-functional models and scoreboards of one instance

`timescale 1ps / 1fs
`include "atw_defs.vh"

package atw_bfm_pkg;
  import atw_ref_pkg::*;
  import atw_model_pkg::*;
  import atw_pcap_pkg::*;

  // Build size, set by the test runner
`ifndef ATW_TB_PORTS
  `define ATW_TB_PORTS 4
`endif
`ifndef ATW_TB_DOMAINS
  `define ATW_TB_DOMAINS 4
`endif
  localparam int NP = `ATW_TB_PORTS;
  localparam int ND = `ATW_TB_DOMAINS;
  localparam int MAC_DELAY = 6;
  // Access cycles of every APB transfer, PREADY high in the last
  localparam int ACCESS_CYCLES = 6;
  localparam atw_fine_t CYCLE_FINE = atw_fine_t'(64'd12_5) * ATW_FINE_PER_NS / 10;
  localparam atw_fine_t PHASE_FINE = atw_fine_t'(`ATW_PHASE_STEP) <<< 16;

  // Allow one LSB (2^-16 ns) on a relayed correctionField and on the
  // published peer delay results
  localparam atw_ivl_t TOLERANCE_LSB = 1;

  // Trigger on every finished APB access. A wait on this package event is
  // scheduled as a static trigger, where a blocking get() on a mailbox in a
  // class would be polled in every evaluation of the model.
  event apb_done_put;

  // ------------------------------------------------------------------
  // APB master, advanced by tick() once per cycle

  class atw_apb_req;
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit slverr;
    int cycles;
    bit finished;
  endclass

  class atw_apb;
    virtual atw_dut_if #(NP, ND) vif;
    string name;
    atw_apb_req queue[$];
    atw_apb_req active;
    int phase;
    int wait_cycles;
    int errors;
    bit check_timing;

    function new(virtual atw_dut_if #(NP, ND) vif_in, string inst_name);
      vif = vif_in;
      name = inst_name;
      active = null;
      phase = 0;
      errors = 0;
      check_timing = 1;
    endfunction

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
    endfunction

    function void tick(bit in_reset);
      // Release the bus after the cycle in which pready was high
      if (active != null && phase == 3) begin
        active.finished = 1;
        ->apb_done_put;
        active = null;
        phase = 0;
        idle();
      end

      // Wait for pready in the access phase
      if (active != null && phase == 2) begin
        wait_cycles++;
        if (vif.pready === 1'b1) begin
          active.data = active.write ? active.data : vif.prdata;
          active.slverr = vif.pslverr;
          active.cycles = wait_cycles;
          if (check_timing && wait_cycles != ACCESS_CYCLES) begin
            errors++;
            $display("ERROR %s: APB access to %h took %0d access cycles, expected %0d", name,
                     active.addr, wait_cycles, ACCESS_CYCLES);
          end
          phase = 3;
        end else if (wait_cycles > 64) begin
          errors++;
          $display("ERROR %s: APB access to %h never completed", name, active.addr);
          active.slverr = 1;
          phase = 3;
        end
        return;
      end
      if (active != null && phase == 1) begin
        vif.penable = 1;
        phase = 2;
        wait_cycles = 1;
        return;
      end

      // Start a setup phase
      if (active == null && queue.size() > 0 && !in_reset) begin
        active = queue.pop_front();
        vif.psel = 1;
        vif.penable = 0;
        vif.pwrite = active.write;
        vif.paddr = active.addr;
        vif.pwdata = active.write ? active.data : 32'd0;
        vif.pstrb = active.write ? active.strb : 4'd0;
        phase = 1;
      end
    endfunction

    // Wait for this request itself, because processes running in parallel
    // may have queued accesses that finish before it
    task automatic access(atw_apb_req req);
      req.finished = 0;
      queue.push_back(req);
      while (!req.finished) @(apb_done_put);
    endtask

    task automatic write(logic [15:0] addr, logic [31:0] data, output bit slverr,
                         input logic [3:0] strb = 4'hF);
      atw_apb_req req;
      req = new();
      req.write = 1;
      req.addr = addr;
      req.data = data;
      req.strb = strb;
      access(req);
      slverr = req.slverr;
    endtask

    task automatic read(logic [15:0] addr, output logic [31:0] data, output bit slverr);
      atw_apb_req req;
      req = new();
      req.write = 0;
      req.addr = addr;
      req.strb = 0;
      access(req);
      data = req.data;
      slverr = req.slverr;
    endtask
  endclass

  // ------------------------------------------------------------------
  // Frame offered by the MAC model

  class atw_mac_frame;
    atw_bytes_t data;
    bit transit;
    logic [`ATW_TS_W-1:0] ts;
    logic [2:0] in_port;
    bit sw_req;
    logic [15:0] sw_tag;
    bit may_cut;
    function new();
      transit = 0;
      ts = 0;
      in_port = 0;
      sw_req = 0;
      sw_tag = 0;
      may_cut = 0;
    endfunction
  endclass

  // Beat record used by the MAC RX delay check
  typedef struct {
    bit valid;
    logic [15:0] data;
    bit sof;
    bit eof;
    bit odd;
    bit err;
    int phase;
    longint cycle;
    bit cut;
    bit cuts;
  } atw_beat_t;

  // Peer delay state seen by the relay check
  typedef struct {
    int nrr_eps;
    atw_ivl_t mld;
    longint index;
    longint cycle;
  } atw_pd_state_t;

  typedef struct {
    logic [79:0] src;
    logic [15:0] seq;
    atw_fine_t t_in;
    atw_ivl_t corr;
  } atw_pending_t;

  typedef struct {
    atw_fine_t t_in;
    atw_ivl_t corr;
    int csro;
    atw_pd_state_t pd[$];
    longint pd_next;
    longint cycle;
    int relayed;
  } atw_accepted_t;

  // One frame as a PHY adapter saw it: sof cycle, phase and reference plane time
  class atw_phy_record;
    atw_bytes_t data;
    longint sof_cycle;
    longint eof_cycle;
    int phase;
    real edge_ns;
    real period_ns;
    real plane_ns;
    real eof_ns;
    atw_ivl_t latency;
    bit speed_1g;
    bit err;
  endclass

  // ------------------------------------------------------------------
  // One atw_ptp instance with its PHY adapters, MAC models and checks

  class atw_instance;
    virtual atw_dut_if #(NP, ND) vif;
    string name;
    int index;
    atw_osc osc;
    atw_apb apb;
    atw_gm gm;
    string build_dir;
    int errors;
    bit verbose;

    // Cycle and reset
    longint cycle;
    real edge_ns;
    real period_ns;
    bit rst_n;
    longint release_cycle;
    bit core_reset_edge;
    bit released_once;
    bit clock_running;
    bit clock_id_written;
    bit release_request;

    // LocalClock model: value in cycle k is (k - local_zero) x 12.5 ns
    bit local_valid;
    longint local_zero;

    // Configuration mirrored from the registers
    logic [63:0] clock_id;
    atw_ivl_t rx_lat[NP];
    atw_ivl_t tx_lat[NP];
    atw_ivl_t asymmetry[NP];
    bit speed_1g[NP];
    bit link_up[NP];
    bit port_reset[NP];
    int slave_port;

    // Frame records of the PHY adapters, kept while keep_records is set
    bit keep_records;
    atw_phy_record rx_open[NP];
    atw_phy_record tx_open[NP];
    atw_phy_record rx_records[NP][$];
    atw_phy_record tx_records[NP][$];
    bit master_port[NP];
    int nrr_window;

    // PHY RX adapter. A frame in rx_on_tx_sof[p] is started on PHY RX in the
    // cycle in which the next sof is accepted on PHY TX of the same port.
    atw_wire rx_wire[NP];
    atw_wire_frame rx_on_tx_sof[NP][$];
    int rx_same_cycle[NP];

    // A frame of the test (id below 0) starts after the inter-frame gap, and
    // a wire frame that arrives while one plays is held back behind it and
    // starts at phase 0 (displaced), as a PHY would queue it
    real rx_last_eof_ns[NP];
    real rx_free_ns[NP];
    int rx_displaced[NP];
    atw_wire_frame rx_frame[NP];
    int rx_beat[NP];
    int rx_phase[NP];
    real rx_start_ns[NP];
    atw_beat_t rx_history[NP][$];
    int rx_frames[NP];

    // A core reset met the PHY RX frame, so its remaining beats must not reach MAC RX
    bit rx_cut[NP];

    // A PHY RX frame was left without its eof, and the idle cycles still to
    // go before the sof that cuts it
    bit rx_unended[NP];
    int rx_idle_hold[NP];

    // PHY TX adapter
    atw_wire tx_wire[NP];
    atw_wire_frame tx_frame[NP];
    real tx_credit[NP];
    real tx_free_ns[NP];
    int tx_stall_pct[NP];
    longint tx_sof_cycle[NP];
    int tx_phase[NP];
    atw_fine_t tx_sof_tod[NP][ND];
    longint tx_phase_due[NP];
    atw_bytes_t tx_bytes[NP];
    bit tx_in_frame[NP];
    int tx_frames[NP];
    int tx_err_frames[NP];
    atw_pcap pcap[NP];

    // PHY TX stream rules: the cycle of the last eof taken, a sof offered
    // and not yet taken, and whether a core reset met that sof
    longint tx_eof_cycle[NP];
    bit tx_sof_waiting[NP];
    longint tx_sof_offered[NP];
    bit tx_core_cut[NP];

    // Ready driven by the test in place of the line-rate pacing: high but for
    // the random stalls of tx_stall_pct and a hold of tx_hold_cycles from the
    // first cycle in which beat tx_hold_beat of a frame is offered (-1 for
    // none). The hold fires once and leaves its cycle in tx_hold_cycle.
    bit tx_ready_held[NP];
    int tx_hold_beat[NP];
    int tx_hold_cycles[NP];
    int tx_hold_left[NP];
    longint tx_hold_cycle[NP];

    // Port reset against the open PHY TX frame: the link was down at the last
    // rising edge, the cycle a link-down reset first met the frame (-1 for
    // none), a PORT_RESET request met it, and local frames cut
    bit tx_link_rst[NP];
    bit tx_link_low[NP];
    longint tx_cut_cycle[NP];
    bit tx_cut_requested[NP];
    int local_frames_cut[NP];

    // MAC models
    atw_mac_frame mac_queue[NP][$];
    atw_mac_frame mac_active[NP];
    atw_mac_frame last_offered[NP];
    int mac_beat[NP];
    bit mac_ready_seen[NP];
    bit mac_drove[NP];
    bit mac_gap_allowed;
    atw_mac_frame mac_expect[NP][$];
    int mac_frames_sent[NP];
    int mac_frames_checked[NP];
    int mac_frames_cut[NP];
    // Tail of a MAC TX frame whose sof came before the clock started. It is
    // offered through a core reset and never expected on PHY TX, and
    // mac_tail_taken counts its beats taken at edges outside reset.
    bit mac_tail[NP];
    int mac_tail_taken[NP];
    atw_bytes_t mac_rx_bytes[NP];
    atw_fine_t mac_rx_ts_fine[NP];
    bit mac_rx_in_frame[NP];
    int mac_rx_frames[NP];

    // MAC RX stream rules: a frame is open, the cycle a core reset met it
    // (-1 for none), and a run of beats outside a frame is being reported
    bit mac_rx_open[NP];
    longint mac_rx_cut_cycle[NP];
    bit mac_rx_stray[NP];
    int mac_rx_cut_closed[NP];
    int mac_rx_sof_cuts[NP];
    int ts_checked[NP];
    int ready_changes;

    // Peer delay model of the DUT initiator
    atw_pd_port pd_model[NP];
    longint pd_t1_cycle[NP][logic [15:0]];
    int pd_t1_phase[NP][logic [15:0]];
    atw_fine_t pd_t2[NP][logic [15:0]];
    atw_fine_t pd_t4[NP][logic [15:0]];
    int pd_resps[NP][logic [15:0]];
    bit pd_one_step[NP][logic [15:0]];
    logic [159:0] pd_resp_ids[NP][logic [15:0]];
    atw_pd_state_t pd_hist[NP][$];
    atw_pd_state_t pd_later[NP][$];
    longint pd_states[NP];

    // Pdelay_Req frames sent, with the sof cycle and sequenceId of the last
    int pd_req_sent[NP];
    longint pd_req_sof[NP];
    logic [15:0] pd_req_seq[NP];

    // Relay model, kept per domainNumber because every domain numbers its
    // Syncs from one and relays through the same ports
    bit pending_valid[logic [7:0]];
    atw_pending_t pending[logic [7:0]];
    bit last_seq_valid[logic [7:0]];
    logic [15:0] last_seq[logic [7:0]];
    logic [79:0] last_src[logic [7:0]];
    atw_accepted_t accepted[logic [7:0]][atw_fine_t];
    longint eg_sync_cycle[NP][logic [23:0]];
    int eg_sync_phase[NP][logic [23:0]];
    int relay_checked;
    int relay_failed;
    int relay_unknown;
    int relay_checked_dom[logic [7:0]];
    int relay_failed_dom[logic [7:0]];
    atw_fine_t poisoned[$];

    // Domains this instance originates as grandmaster, domainNumber to domain
    // index. Their Syncs and Follow_Ups are checked against the domain time of
    // the Sync departure instead of the relay model.
    int gm_domain_index[logic [7:0]];
    atw_fine_t eg_gm_departure[NP][logic [23:0]];
    int gm_fu_checked;
    int gm_fu_failed;

    // Transit frames with this source address are checked by their test
    logic [47:0] transit_src_mac;

    // Domain time checks
    atw_fine_t tod_prev[ND];
    logic [3:0] epoch_prev[ND];
    bit tod_prev_valid[ND];
    int steps_seen[ND];
    int steps_allowed[ND];
    int te_every;
    bit te_active;
    real te_max;
    real te_last;
    real te_sum;
    int te_samples;
    real te_limit;
    int te_violations;

    function new(virtual atw_dut_if #(NP, ND) vif_in, int inst_index, string dir);
      vif = vif_in;
      index = inst_index;
      name = $sformatf("inst%0d", inst_index);
      build_dir = dir;
      osc = new();
      apb = new(vif_in, name);
      gm = null;
      errors = 0;
      verbose = $test$plusargs("PD_TRACE");
      cycle = 0;
      edge_ns = 0.0;
      period_ns = 12.5;
      rst_n = 0;
      release_cycle = 0;
      core_reset_edge = 1;
      clock_running = 0;
      clock_id_written = 0;
      release_request = 0;
      local_valid = 0;
      local_zero = 0;
      clock_id = {40'h00_1B_19_FF_FE, 16'h0000, 8'(inst_index + 1)};
      slave_port = 0;
      nrr_window = 8;
      keep_records = 0;
      for (int p = 0; p < NP; p++) begin
        rx_lat[p] = 0;
        tx_lat[p] = 0;
        asymmetry[p] = 0;
        speed_1g[p] = 1;
        link_up[p] = 0;
        port_reset[p] = 0;
        master_port[p] = 0;
        pd_states[p] = 0;
        pd_req_sent[p] = 0;
        pd_req_sof[p] = -1;
        pd_req_seq[p] = 0;
        rx_wire[p] = null;
        tx_wire[p] = null;
        rx_frame[p] = null;
        tx_frame[p] = null;
        rx_open[p] = null;
        tx_open[p] = null;
        tx_credit[p] = 0.0;
        tx_free_ns[p] = 0.0;
        tx_stall_pct[p] = 0;
        tx_phase_due[p] = -1;
        tx_in_frame[p] = 0;
        tx_frames[p] = 0;
        tx_err_frames[p] = 0;
        tx_eof_cycle[p] = -2;
        tx_sof_waiting[p] = 0;
        tx_sof_offered[p] = -1;
        tx_core_cut[p] = 0;
        tx_ready_held[p] = 0;
        tx_hold_beat[p] = -1;
        tx_hold_cycles[p] = 0;
        tx_hold_left[p] = 0;
        tx_hold_cycle[p] = -1;
        rx_cut[p] = 0;
        rx_unended[p] = 0;
        rx_idle_hold[p] = 0;
        mac_rx_open[p] = 0;
        mac_rx_cut_cycle[p] = -1;
        mac_rx_stray[p] = 0;
        mac_rx_cut_closed[p] = 0;
        mac_rx_sof_cuts[p] = 0;
        tx_link_rst[p] = 0;
        tx_link_low[p] = 0;
        tx_cut_cycle[p] = -1;
        tx_cut_requested[p] = 0;
        local_frames_cut[p] = 0;
        rx_frames[p] = 0;
        rx_same_cycle[p] = 0;
        rx_last_eof_ns[p] = 0.0;
        rx_free_ns[p] = 0.0;
        rx_displaced[p] = 0;
        mac_active[p] = null;
        last_offered[p] = null;
        mac_ready_seen[p] = 0;
        mac_drove[p] = 0;
        mac_frames_sent[p] = 0;
        mac_frames_checked[p] = 0;
        mac_frames_cut[p] = 0;
        mac_tail[p] = 0;
        mac_tail_taken[p] = 0;
        mac_rx_in_frame[p] = 0;
        mac_rx_frames[p] = 0;
        ts_checked[p] = 0;
        pd_model[p] = new(4, 100, 4);
        pcap[p] = new();
      end
      mac_gap_allowed = 0;
      ready_changes = 0;
      pending_valid.delete();
      last_seq_valid.delete();
      relay_checked = 0;
      relay_failed = 0;
      relay_unknown = 0;
      relay_checked_dom.delete();
      relay_failed_dom.delete();
      gm_fu_checked = 0;
      gm_fu_failed = 0;
      transit_src_mac = 0;
      for (int d = 0; d < ND; d++) begin
        tod_prev_valid[d] = 0;
        steps_seen[d] = 0;
        steps_allowed[d] = 1000;
      end
      te_every = 16;
      te_active = 0;
      te_max = 0.0;
      te_last = 0.0;
      te_sum = 0.0;
      te_samples = 0;
      te_limit = 0.0;
      te_violations = 0;
      drive_idle();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 40) $display("ERROR %s @%0.1f ns: %s", name, now_ns(), text);
      stop_on_error(text);
    endfunction

    function void open_pcap();
      for (int p = 0; p < NP; p++) begin
        void'(pcap[p].open($sformatf("%s/%s_port%0d.pcap", build_dir, name, p)));
      end
    endfunction

    function void close_pcap();
      for (int p = 0; p < NP; p++) pcap[p].close();
    endfunction

    function void drive_idle();
      vif.rst_n = 0;
      apb.idle();
      vif.port_link_up = '0;
      vif.port_speed = '1;
      vif.phy_rx_valid = '0;
      vif.phy_rx_data = '0;
      vif.phy_rx_sof = '0;
      vif.phy_rx_eof = '0;
      vif.phy_rx_odd = '0;
      vif.phy_rx_err = '0;
      vif.phy_rx_phase = '0;
      vif.mac_tx_valid = '0;
      vif.mac_tx_data = '0;
      vif.mac_tx_sof = '0;
      vif.mac_tx_eof = '0;
      vif.mac_tx_odd = '0;
      vif.mac_tx_err = '0;
      vif.mac_tx_transit = '0;
      vif.mac_tx_ts = '0;
      vif.mac_tx_in_port = '0;
      vif.mac_tx_sw_req = '0;
      vif.mac_tx_sw_tag = '0;
      vif.phy_tx_ready = '0;
      vif.phy_tx_phase_valid = '0;
      vif.phy_tx_phase = '0;
      vif.pps_in = 0;
      vif.event_in = '0;
    endfunction

    function atw_fine_t local_at(longint k);
      return atw_fine_t'(k - local_zero) * CYCLE_FINE;
    endfunction

    function logic [79:0] port_identity(int p);
      return {clock_id, 16'(p + 1)};
    endfunction

    // CLOCK_ID as the design holds it, zero until the write
    function logic [79:0] register_identity(int p);
      return {clock_id_written ? clock_id : 64'd0, 16'(p + 1)};
    endfunction

    // Called at the rising edge so the cycle start time is known exactly
    function void rising_edge(real t_ns, logic [NP-1:0] mac_tx_ready);
      // Take MAC TX ready as the DUT sees it at this edge, sampled by tb_top
      for (int p = 0; p < NP; p++) begin
        if (mac_drove[p] && mac_tx_ready[p] !== mac_ready_seen[p] && ready_changes < 5) begin
          ready_changes++;
          error($sformatf("port %0d s_mac_tx_ready changed between the falling and the rising edge", p));
        end
        mac_ready_seen[p] = mac_tx_ready[p] === 1'b1;
      end
      if (clock_running) period_ns = t_ns - edge_ns;
      edge_ns = t_ns;
      clock_running = 1;
      cycle++;

      // Note whether the design takes a core reset at this edge
      core_reset_edge = vif.rst_n !== 1'b1;
    endfunction

    function void set_reset(bit value);
      if (value && !rst_n) begin
        released_once = 1;
        release_cycle = cycle;
        local_valid = 0;
        clear_pdelay();
        clear_sync_pairing();
        clock_id_written = 0;
        for (int d = 0; d < ND; d++) tod_prev_valid[d] = 0;
      end
      rst_n = value;
      vif.rst_n = value;
    endfunction

    // ------------------------------------------------------------------
    // Per cycle, at the falling edge

    function void tick();
      if (release_request) begin
        release_request = 0;
        set_reset(1);
      end
      apb.tick(!rst_n);
      // The port's reset follows a low link two edges later, through port_rst and the port's
      // own register of it
      for (int p = 0; p < NP; p++) begin
        tx_link_rst[p] = tx_link_low[p];
        tx_link_low[p] = vif.port_link_up[p] !== 1'b1;
      end
      vif.port_link_up = '0;
      for (int p = 0; p < NP; p++) begin
        vif.port_link_up[p] = link_up[p];
        if (port_reset[p] || !link_up[p]) begin
          clear_port_pdelay(p);
          if (p == slave_port) clear_sync_pairing();
        end
        vif.port_speed[p] = speed_1g[p];
        phy_rx_tick(p);
        phy_tx_tick(p);
        mac_tx_tick(p);
        mac_rx_tick(p);
      end
      tod_tick();
    endfunction

    // ------------------------------------------------------------------
    // PHY RX adapter

    function void phy_rx_tick(int p);
      atw_beat_t beat;
      beat = '{default: 0};
      beat.cycle = cycle;

      // Cut the frame in progress when the design takes a core reset
      if (core_reset_edge && rx_frame[p] != null) rx_cut[p] = 1;

      // Start a frame in the first cycle at or after its arrival, or after
      // the idle cycles that follow a frame left without its eof
      if (rx_frame[p] == null && rx_idle_hold[p] > 0) begin
        rx_idle_hold[p]--;
      end else if (rx_frame[p] == null && rx_wire[p] != null) begin
        while (rx_wire[p].stream.size() > 0 &&
               rx_wire[p].stream[0].arrive_ns + fine_to_ns(atw_ivl_to_fine(rx_lat[p])) <= edge_ns) begin
          atw_wire_frame f;
          real late;
          f = rx_wire[p].stream.pop_front();
          if (!link_up[p]) continue;
          if (f.id < 0 || f.arrive_ns + fine_to_ns(atw_ivl_to_fine(rx_lat[p])) < rx_free_ns[p]) begin
            if (edge_ns < rx_last_eof_ns[p] + 20.0 * rx_wire[p].byte_ns() || edge_ns < rx_free_ns[p]) begin
              rx_wire[p].stream.push_front(f);
              break;
            end
            if (f.id >= 0) begin
              rx_displaced[p]++;
              f.id = -2;
            end
            f.arrive_ns = edge_ns - fine_to_ns(atw_ivl_to_fine(rx_lat[p])) - 0.001;
          end
          late = edge_ns - (f.arrive_ns + fine_to_ns(atw_ivl_to_fine(rx_lat[p])));
          rx_frame[p] = f;
          rx_beat[p] = 0;
          rx_start_ns[p] = f.arrive_ns + fine_to_ns(atw_ivl_to_fine(rx_lat[p]));
          rx_phase[p] = int'($floor(late / (period_ns / 16.0)));
          if (rx_phase[p] > 15) begin
            error($sformatf("port %0d RX adapter started %0.3f ns late", p, late));
            rx_phase[p] = 15;
          end
          if (keep_records) begin
            rx_open[p] = new();
            rx_open[p].sof_cycle = cycle;
            rx_open[p].phase = rx_phase[p];
            rx_open[p].edge_ns = edge_ns;
            rx_open[p].period_ns = period_ns;
            rx_open[p].plane_ns = f.arrive_ns;
            rx_open[p].latency = rx_lat[p];
            rx_open[p].speed_1g = speed_1g[p];
          end
          break;
        end
      end

      // Present the next beat at line rate
      if (rx_frame[p] != null) begin
        atw_wire_frame f;
        int first;
        f = rx_frame[p];
        first = 2 * rx_beat[p];
        if ((f.dense || edge_ns >= rx_start_ns[p] + real'(first) * rx_wire[p].byte_ns()) &&
            (f.data.size() >= first + 3 || (f.done && f.data.size() > first))) begin
          beat.valid = 1;
          beat.sof = (rx_beat[p] == 0);
          beat.data[15:8] = f.data[first];
          beat.data[7:0] = (first + 1 < f.data.size()) ? f.data[first+1] : 8'h00;
          beat.eof = f.done && (first + 2 >= f.data.size());
          beat.odd = beat.eof && (first + 1 == f.data.size());
          beat.err = beat.eof && f.err;
          beat.phase = beat.sof ? rx_phase[p] : 0;
          if (beat.sof) begin
            rx_cut[p] = 0;
            beat.cuts = rx_unended[p];
            rx_unended[p] = 0;
          end
          beat.cut = rx_cut[p];
          rx_beat[p]++;
          if (beat.eof) begin
            rx_frame[p] = null;
            rx_frames[p]++;
            rx_last_eof_ns[p] = edge_ns;
            if (f.id < 0) rx_free_ns[p] = edge_ns + 20.0 * rx_wire[p].byte_ns();
            if (rx_open[p] != null) begin
              rx_open[p].data = f.data;
              rx_open[p].eof_cycle = cycle;
              rx_open[p].eof_ns = edge_ns;
              rx_open[p].err = f.err;
              rx_records[p].push_back(rx_open[p]);
              rx_open[p] = null;
            end
          end else if (f.stop_beats > 0 && rx_beat[p] == f.stop_beats) begin
            // Leave the frame open for the next sof to cut
            rx_frame[p] = null;
            rx_frames[p]++;
            rx_open[p] = null;
            rx_unended[p] = 1;
            rx_idle_hold[p] = f.stop_idle;
          end
        end
      end

      vif.phy_rx_valid[p] = beat.valid;
      vif.phy_rx_sof[p] = beat.sof;
      vif.phy_rx_eof[p] = beat.eof;
      vif.phy_rx_odd[p] = beat.odd;
      vif.phy_rx_err[p] = beat.err;
      vif.phy_rx_data[16*p+:16] = beat.valid ? beat.data : 16'h0000;
      vif.phy_rx_phase[4*p+:4] = 4'(beat.phase);
      rx_history[p].push_back(beat);
      while (rx_history[p].size() > MAC_DELAY + 1) void'(rx_history[p].pop_front());
    endfunction

    // ------------------------------------------------------------------
    // MAC RX check: the PHY RX stream 6 cycles later, with the timestamp.
    // The beats of a PHY RX frame that a core reset cut are not passed.

    function void mac_rx_tick(int p);
      atw_beat_t expected;
      bit cutting;
      bit valid;
      bit sof;
      bit eof;
      bit odd;
      bit err;
      logic [15:0] data;
      valid = vif.mac_rx_valid[p];
      sof = vif.mac_rx_sof[p];
      eof = vif.mac_rx_eof[p];
      odd = vif.mac_rx_odd[p];
      err = vif.mac_rx_err[p];
      data = vif.mac_rx_data[16*p+:16];
      cutting = rx_history[p].size() >= MAC_DELAY + 1 && rx_history[p][0].cuts;
      mac_rx_rules(p, valid === 1'b1, sof === 1'b1, eof === 1'b1, err === 1'b1, cutting);
      if (core_reset_edge) mac_rx_in_frame[p] = 0;
      if (!rst_n || cycle - release_cycle < MAC_DELAY + 2) return;
      if (rx_history[p].size() < MAC_DELAY + 1) return;
      expected = rx_history[p][0];
      if (expected.cut) expected.valid = 0;

      if (valid !== expected.valid ||
          (expected.valid && (sof !== expected.sof || eof !== expected.eof ||
                              data !== expected.data ||
                              (eof && (odd !== expected.odd || err !== expected.err))))) begin
        error($sformatf("port %0d MAC RX beat v%0b s%0b e%0b %h, PHY RX 6 cycles earlier v%0b s%0b e%0b %h%s",
                        p, valid, sof, eof, data, expected.valid, expected.sof, expected.eof,
                        expected.data, expected.cut ? " (the rest of a frame cut by a core reset, not passed)" : ""));
      end
      if (valid !== 1'b1) return;

      // Collect the frame and its ingress timestamp
      if (sof) begin
        atw_fine_t ts;
        atw_fine_t model;
        ts = atw_ts_to_fine(atw_ts_unpack(vif.mac_rx_ts[`ATW_TS_W*p+:`ATW_TS_W]));
        check_ingress_ts(p, ts, expected.cycle, expected.phase);

        // Feed the models the timestamp rule, which the check above holds the design to
        mac_rx_ts_fine[p] = ingress_ts(p, expected.cycle, expected.phase);
        mac_rx_bytes[p].delete();
        mac_rx_in_frame[p] = 1;
      end
      if (!mac_rx_in_frame[p]) return;
      mac_rx_bytes[p].push_back(data[15:8]);
      if (!(eof && odd)) mac_rx_bytes[p].push_back(data[7:0]);
      if (eof) begin
        mac_rx_in_frame[p] = 0;
        mac_rx_frames[p]++;
        if (!err) ingress_frame(p, mac_rx_bytes[p], mac_rx_ts_fine[p], expected.cycle);
      end
    endfunction

    // Check the frame rules of MAC RX in every cycle, in reset too: no beat
    // outside a frame, no sof inside one unless PHY RX cut its frame with
    // that sof 6 cycles earlier, and a frame that a core reset meets ends
    // with an eof beat carrying err as its next beat, by the cycle in which
    // the delay check above resumes
    function void mac_rx_rules(int p, bit valid, bit sof, bit eof, bit err, bit cutting);
      // Leave out the power-up reset, in which MAC RX may close a frame that never was
      if (!released_once) return;
      if (core_reset_edge && mac_rx_open[p] && mac_rx_cut_cycle[p] < 0) mac_rx_cut_cycle[p] = cycle;
      if (valid) begin
        if (sof) begin
          if (mac_rx_open[p] && cutting && mac_rx_cut_cycle[p] < 0) begin
            mac_rx_sof_cuts[p]++;
          end else if (mac_rx_open[p]) begin
            error($sformatf("port %0d MAC RX sof in cycle %0d inside a frame%s", p, cycle,
                            (mac_rx_cut_cycle[p] >= 0) ? $sformatf(" that a core reset met in cycle %0d", mac_rx_cut_cycle[p]) : ""));
          end
          mac_rx_open[p] = !eof;
          mac_rx_cut_cycle[p] = -1;
          mac_rx_stray[p] = 0;
        end else if (!mac_rx_open[p]) begin
          if (!mac_rx_stray[p]) error($sformatf("port %0d MAC RX beat without sof in cycle %0d, outside a frame", p, cycle));
          mac_rx_stray[p] = !eof;
        end else begin
          if (mac_rx_cut_cycle[p] >= 0 && !(eof && err)) begin
            error($sformatf("port %0d MAC RX frame goes on in cycle %0d after a core reset met it in cycle %0d, without the eof beat with err (eof %0b err %0b)",
                            p, cycle, mac_rx_cut_cycle[p], eof, err));
          end
          if (eof) begin
            if (mac_rx_cut_cycle[p] >= 0 && err) mac_rx_cut_closed[p]++;
            mac_rx_open[p] = 0;
            mac_rx_cut_cycle[p] = -1;
          end
        end
      end
      if (mac_rx_cut_cycle[p] >= 0 && rst_n && cycle - release_cycle >= MAC_DELAY + 2) begin
        error($sformatf("port %0d MAC RX frame met by a core reset in cycle %0d still has no eof in cycle %0d, %0d cycles after the reset ended",
                        p, mac_rx_cut_cycle[p], cycle, cycle - release_cycle));
        mac_rx_open[p] = 0;
        mac_rx_cut_cycle[p] = -1;
      end
    endfunction

    // Ingress timestamp is T - RX_LAT - phase x 0.78125 ns
    function void check_ingress_ts(int p, atw_fine_t ts, longint sof_cycle, int phase);
      atw_fine_t adjust;
      atw_fine_t model;
      adjust = atw_ivl_to_fine(rx_lat[p]) + atw_fine_t'(phase) * PHASE_FINE;
      if (!local_valid) begin
        atw_fine_t base;
        atw_fine_t rest;
        base = ts + adjust;
        rest = base % CYCLE_FINE;
        local_zero = sof_cycle - longint'(base / CYCLE_FINE);
        local_valid = 1;
        if (rest != 0) error($sformatf("port %0d ingress timestamp %0.5f ns is not a whole number of cycles after latency and phase",
                                       p, fine_to_ns(ts)));
        if (local_zero < release_cycle - 8 || local_zero > release_cycle + 8) begin
          error($sformatf("LocalClock does not restart at zero near reset release (offset %0d cycles)",
                          local_zero - release_cycle));
        end
        $display("%s: LocalClock aligned, zero at cycle %0d (reset released at cycle %0d)", name,
                 local_zero, release_cycle);
        return;
      end
      model = ingress_ts(p, sof_cycle, phase);
      ts_checked[p]++;
      if (ts != model) begin
        error($sformatf("port %0d ingress timestamp %0.5f ns, model %0.5f ns (phase %0d)", p,
                        fine_to_ns(ts), fine_to_ns(model), phase));
      end
    endfunction

    // ------------------------------------------------------------------
    // PHY TX adapter: ready pacing at line rate, departure phase return

    function void phy_tx_tick(int p);
      bit ready;
      bit valid;
      real byte_time;
      real lead;
      vif.phy_tx_phase_valid[p] = (tx_phase_due[p] == cycle);
      vif.phy_tx_phase[4*p+:4] = (tx_phase_due[p] == cycle) ? 4'(tx_phase[p]) : 4'd0;
      valid = vif.phy_tx_valid[p] === 1'b1;

      // Take and drop what PHY TX shows in the power-up reset, with ready
      // high, because the stream state has no defined value before it
      if (!released_once) begin
        vif.phy_tx_ready[p] = 1'b1;
        return;
      end

      // Hold a frame that a core reset meets to the rule of a port reset: a
      // beat taken from this cycle on must be the eof beat with err. A sof
      // still waiting is taken first and the eof beat with err follows.
      if (core_reset_edge) begin
        if (tx_in_frame[p] && tx_cut_cycle[p] < 0) tx_cut_cycle[p] = cycle - 1;
        if (tx_sof_waiting[p]) tx_core_cut[p] = 1;
      end

      // Check that an offered sof stays until it is taken, that a frame has
      // no idle cycle, and that one idle cycle at least separates two frames
      if (tx_sof_waiting[p] && !valid) begin
        error($sformatf("port %0d PHY TX sof offered from cycle %0d is withdrawn in cycle %0d before it was taken (sof %0b eof %0b err %0b with valid low)",
                        p, tx_sof_offered[p], cycle, vif.phy_tx_sof[p], vif.phy_tx_eof[p], vif.phy_tx_err[p]));
        tx_sof_waiting[p] = 0;
        tx_core_cut[p] = 0;
      end
      if (tx_in_frame[p] && !valid) begin
        error($sformatf("port %0d idle cycle %0d inside a PHY TX frame that began in cycle %0d (%0d bytes taken, sof %0b eof %0b err %0b with valid low)",
                        p, cycle, tx_sof_cycle[p], tx_frame[p].data.size(), vif.phy_tx_sof[p], vif.phy_tx_eof[p],
                        vif.phy_tx_err[p]));
        phy_tx_abandon(p);
      end
      if (valid && tx_eof_cycle[p] == cycle - 1) begin
        error($sformatf("port %0d PHY TX valid in cycle %0d (sof %0b), right after the eof taken in cycle %0d, with no idle cycle between two frames",
                        p, cycle, vif.phy_tx_sof[p], tx_eof_cycle[p]));
      end

      byte_time = speed_1g[p] ? 8.0 : 80.0;
      lead = tx_free_ns[p] - (edge_ns + fine_to_ns(atw_ivl_to_fine(tx_lat[p])));
      if (tx_ready_held[p]) begin
        int offered;

        // Drive the ready of the test, with the hold at its beat
        tx_credit[p] = 2.0;
        lead = 0.0;
        ready = $urandom_range(99) >= tx_stall_pct[p];
        offered = tx_in_frame[p] ? tx_frame[p].data.size() / 2 : 0;
        if (valid && tx_hold_beat[p] >= 0 && offered == tx_hold_beat[p] &&
            (tx_in_frame[p] || vif.phy_tx_sof[p] === 1'b1)) begin
          tx_hold_left[p] = tx_hold_cycles[p];
          tx_hold_cycle[p] = cycle;
          tx_hold_beat[p] = -1;
        end
        if (tx_hold_left[p] > 0) begin
          ready = 0;
          tx_hold_left[p]--;
        end
      end else begin
        tx_credit[p] += period_ns / (2.0 * byte_time);
        if (tx_credit[p] > 2.0) tx_credit[p] = 2.0;
        ready = tx_credit[p] >= 1.0 && ($urandom_range(99) >= tx_stall_pct[p]);

        // Hold a sof until it can depart after the last frame, its preamble and
        // gap. The byte credit alone lets a frame after a full credit leave up to
        // two beats and one phase early, and the wire would then delay its
        // arrival behind the departure that the phase reports.
        if (valid && vif.phy_tx_sof[p] === 1'b1 && !tx_in_frame[p] && lead >= period_ns) ready = 0;
      end
      vif.phy_tx_ready[p] = ready;

      // Note a port reset that meets the open frame. The port's reset is in
      // force in this cycle, so only the eof beat with err may follow the
      // beat of this cycle.
      if (tx_in_frame[p] && tx_link_rst[p] && tx_cut_cycle[p] < 0) tx_cut_cycle[p] = cycle;
      if (tx_in_frame[p] && port_reset[p]) tx_cut_requested[p] = 1;

      if (!valid) return;
      if (!ready) begin
        if (vif.phy_tx_sof[p] === 1'b1 && !tx_in_frame[p] && !tx_sof_waiting[p]) begin
          tx_sof_waiting[p] = 1;
          tx_sof_offered[p] = cycle;
        end
        return;
      end
      tx_credit[p] -= 1.0;

      if (vif.phy_tx_sof[p]) begin
        real u;
        if (tx_in_frame[p]) error($sformatf("port %0d PHY TX sof inside a frame", p));
        u = urand() * period_ns;
        if (lead > 0.0) u = lead + (u / period_ns) * (period_ns - lead);
        tx_phase[p] = int'($floor(u / (period_ns / 16.0)));
        if (tx_phase[p] > 15) tx_phase[p] = 15;
        tx_sof_cycle[p] = cycle;
        for (int d = 0; d < ND; d++) tx_sof_tod[p][d] = tod_fine(d);
        if (rx_on_tx_sof[p].size() > 0 && rx_frame[p] == null && rx_wire[p] != null && link_up[p] &&
            edge_ns >= rx_last_eof_ns[p] + 20.0 * rx_wire[p].byte_ns()) begin
          rx_start_now(p);
        end
        tx_phase_due[p] = cycle + 2;
        tx_in_frame[p] = 1;
        tx_cut_cycle[p] = (tx_link_rst[p] || tx_core_cut[p] || core_reset_edge) ? cycle : -1;
        tx_cut_requested[p] = port_reset[p];
        tx_sof_waiting[p] = 0;
        tx_core_cut[p] = 0;
        tx_bytes[p].delete();
        tx_frame[p] = new();
        tx_frame[p].depart_ns = edge_ns + fine_to_ns(atw_ivl_to_fine(tx_lat[p])) + u;
        if (keep_records) begin
          tx_open[p] = new();
          tx_open[p].sof_cycle = cycle;
          tx_open[p].phase = tx_phase[p];
          tx_open[p].edge_ns = edge_ns;
          tx_open[p].period_ns = period_ns;
          tx_open[p].plane_ns = tx_frame[p].depart_ns;
          tx_open[p].latency = tx_lat[p];
          tx_open[p].speed_1g = speed_1g[p];
        end
        if (tx_wire[p] != null && link_up[p]) tx_wire[p].start(tx_frame[p]);
      end else if (!tx_in_frame[p]) begin
        error($sformatf("port %0d PHY TX beat without sof", p));
        return;
      end else if (tx_cut_cycle[p] >= 0 && cycle > tx_cut_cycle[p] && !(vif.phy_tx_eof[p] && vif.phy_tx_err[p])) begin
        error($sformatf("port %0d PHY TX frame goes on %0d cycles after a reset met it, without the eof beat with err",
                        p, cycle - tx_cut_cycle[p]));
      end

      tx_frame[p].data.push_back(vif.phy_tx_data[16*p+8+:8]);
      if (!(vif.phy_tx_eof[p] && vif.phy_tx_odd[p])) tx_frame[p].data.push_back(vif.phy_tx_data[16*p+:8]);
      if (vif.phy_tx_eof[p]) phy_tx_frame_end(p);
    endfunction

    // Frame end, in a method of its own because the frame checks below need
    // queue temporaries that would otherwise be built in every cycle
    function void phy_tx_frame_end(int p);
      // Hold ready low for the preamble and inter-frame gap, 20 byte times,
      // so the departure time of the next frame is the time it enters the wire
      tx_credit[p] -= 10.0;
      tx_in_frame[p] = 0;
      tx_eof_cycle[p] = cycle;
      tx_free_ns[p] = tx_frame[p].depart_ns + real'(tx_frame[p].data.size() + 20) * (speed_1g[p] ? 8.0 : 80.0);
      tx_frame[p].err = vif.phy_tx_err[p];
      if (tx_wire[p] != null && link_up[p]) tx_wire[p].finish(tx_frame[p]);
      tx_frames[p]++;
      if (tx_frame[p].err) tx_err_frames[p]++;
      if (tx_open[p] != null) begin
        tx_open[p].data = tx_frame[p].data;
        tx_open[p].eof_cycle = cycle;
        tx_open[p].eof_ns = edge_ns;
        tx_open[p].err = tx_frame[p].err;
        tx_records[p].push_back(tx_open[p]);
        tx_open[p] = null;
      end
      // Leave out transit frames that are meant to stay bad (FCS or versionPTP)
      if (transit_src_mac == 0 || atw_get(tx_frame[p].data, 6, 6) != transit_src_mac ||
          (atw_fcs_ok(tx_frame[p].data) && atw_parse(tx_frame[p].data).msg.version == `ATW_VERSION_PTP)) begin
        void'(pcap[p].write_ptp(tx_frame[p].data, tx_frame[p].err, longint'(tx_frame[p].depart_ns)));
      end
      egress_frame(p, tx_frame[p].data, tx_frame[p].err, tx_sof_cycle[p], tx_phase[p]);
    endfunction

    // Give up a frame that lost its valid before the eof
    function void phy_tx_abandon(int p);
      tx_in_frame[p] = 0;
      if (tx_wire[p] != null && link_up[p]) begin
        tx_frame[p].err = 1;
        tx_wire[p].finish(tx_frame[p]);
      end
      tx_free_ns[p] = tx_frame[p].depart_ns + real'(tx_frame[p].data.size() + 20) * (speed_1g[p] ? 8.0 : 80.0);
      tx_open[p] = null;
    endfunction

    function atw_fine_t ingress_ts(int p, longint sof_cycle, int phase);
      return local_at(sof_cycle) - atw_ivl_to_fine(rx_lat[p]) - atw_fine_t'(phase) * PHASE_FINE;
    endfunction

    function atw_fine_t egress_ts(int p, longint sof_cycle, int phase);
      return local_at(sof_cycle) + atw_ivl_to_fine(tx_lat[p]) + atw_fine_t'(phase) * PHASE_FINE;
    endfunction

    // Start the held frame in this cycle, in place of the idle beat that
    // phy_rx_tick has already driven
    function void rx_start_now(int p);
      atw_wire_frame f;
      f = rx_on_tx_sof[p].pop_front();
      f.id = -1;
      f.arrive_ns = edge_ns - fine_to_ns(atw_ivl_to_fine(rx_lat[p])) - 0.001;
      f.done = 1;
      rx_wire[p].stream.push_front(f);
      void'(rx_history[p].pop_back());
      phy_rx_tick(p);
      rx_same_cycle[p]++;
    endfunction

    // ------------------------------------------------------------------
    // MAC TX model: contiguous frames paced only by ready

    function void mac_tx_tick(int p);
      atw_mac_frame f;
      int first;

      // Account for the beat offered in the last cycle
      if (mac_drove[p] && mac_ready_seen[p]) begin
        mac_beat[p]++;
        if (mac_tail[p] && !core_reset_edge) mac_tail_taken[p]++;
        if (2 * mac_beat[p] >= mac_active[p].data.size()) begin
          if (!mac_tail[p]) mac_frames_sent[p]++;
          mac_active[p] = null;
          mac_tail[p] = 0;
        end
      end
      mac_drove[p] = 0;

      if (!rst_n && mac_active[p] != null && !mac_tail[p]) begin
        mac_active[p] = null;
        mac_ready_seen[p] = 0;
      end
      if (mac_active[p] == null && mac_queue[p].size() > 0 && !port_reset[p] && link_up[p]) begin
        mac_active[p] = mac_queue[p].pop_front();
        last_offered[p] = mac_active[p];
        mac_beat[p] = 0;
        if (!mac_active[p].transit) mac_expect[p].push_back(mac_active[p]);
      end

      f = mac_active[p];
      vif.mac_tx_valid[p] = (f != null);
      vif.mac_tx_sof[p] = 0;
      vif.mac_tx_eof[p] = 0;
      vif.mac_tx_odd[p] = 0;
      vif.mac_tx_err[p] = 0;
      vif.mac_tx_transit[p] = 0;
      vif.mac_tx_sw_req[p] = 0;
      mac_ready_seen[p] = vif.mac_tx_ready[p] === 1'b1;
      if (f == null) return;
      first = 2 * mac_beat[p];
      vif.mac_tx_data[16*p+:16] = {f.data[first], (first + 1 < f.data.size()) ? f.data[first+1] : 8'h00};
      vif.mac_tx_sof[p] = (mac_beat[p] == 0);
      vif.mac_tx_eof[p] = (first + 2 >= f.data.size());
      vif.mac_tx_odd[p] = (first + 1 == f.data.size());
      vif.mac_tx_transit[p] = f.transit;
      vif.mac_tx_ts[`ATW_TS_W*p+:`ATW_TS_W] = f.ts;
      vif.mac_tx_in_port[3*p+:3] = f.in_port;
      vif.mac_tx_sw_req[p] = f.sw_req;
      vif.mac_tx_sw_tag[16*p+:16] = f.sw_tag;
      mac_drove[p] = 1;
    endfunction

    function int last_offered_size(int p);
      return (last_offered[p] == null) ? 0 : last_offered[p].data.size();
    endfunction

    function int last_offered_match(int p, atw_bytes_t frame);
      if (last_offered[p] == null) return -1;
      for (int i = 0; i < frame.size(); i++) begin
        if (i >= last_offered[p].data.size() || frame[i] != last_offered[p].data[i]) return i;
      end
      return frame.size();
    endfunction

    // Power-up inside frames: PHY RX of port p shows rx_data from beat
    // rx_first on, one beat per cycle, and MAC TX offers tx_data from beat
    // tx_first on, neither with its sof. Call it before the clock starts and
    // then tick() once to drive cycle 0.
    function void start_tails(int p, atw_bytes_t rx_data, int rx_first, atw_bytes_t tx_data, int tx_first);
      atw_wire_frame f;
      f = new();
      f.data = rx_data;
      f.done = 1;
      f.id = -1;
      rx_frame[p] = f;
      rx_beat[p] = rx_first;
      rx_phase[p] = 0;
      rx_start_ns[p] = -1.0e9;
      mac_active[p] = new();
      mac_active[p].data = tx_data;
      last_offered[p] = mac_active[p];
      mac_beat[p] = tx_first;
      mac_tail[p] = 1;
      mac_tail_taken[p] = 0;
    endfunction

    function void mac_send(int p, atw_mac_frame f);
      mac_queue[p].push_back(f);
    endfunction

    // Non-PTP frame with a good FCS and a recognisable payload
    function atw_mac_frame mac_data_frame(int p, int length, int serial);
      atw_mac_frame f;
      atw_bytes_t body;
      f = new();
      atw_put(body, 48'h02_00_00_00_AA_00 | 48'(p), 6);
      atw_put(body, 48'h02_00_00_00_BB_00 | 48'(index), 6);
      atw_put(body, 16'h88B5, 2);
      atw_put(body, 32'(serial), 4);
      while (body.size() < length - 4) body.push_back(8'($urandom));
      f.data = atw_fcs_append(body);
      return f;
    endfunction

    // ------------------------------------------------------------------
    // Domain time: monotonic outside steps, time error to the grandmaster

    function atw_fine_t tod_fine(int d);
      atw_ts_t ts;
      ts.sec = vif.tod_sec[`ATW_SEC_W*d+:`ATW_SEC_W];
      ts.ns = vif.tod_ns[`ATW_NS_W*d+:`ATW_NS_W];
      ts.frac = vif.tod_frac[`ATW_TS_FRAC_W*d+:`ATW_TS_FRAC_W];
      return atw_ts_to_fine(ts);
    endfunction

    function void tod_tick();
      if (!rst_n || cycle - release_cycle < 4) return;
      for (int d = 0; d < ND; d++) begin
        atw_fine_t now_fine;
        logic [3:0] epoch;
        now_fine = tod_fine(d);
        epoch = vif.tod_epoch[4*d+:4];
        if ($isunknown(epoch) || $isunknown(vif.tod_ns[`ATW_NS_W*d+:`ATW_NS_W])) begin
          error($sformatf("domain %0d time of day unknown", d));
          continue;
        end
        if (tod_prev_valid[d]) begin
          if (epoch != epoch_prev[d]) begin
            steps_seen[d]++;
            if (steps_seen[d] > steps_allowed[d]) begin
              error($sformatf("domain %0d stepped (epoch %0d to %0d) without a command", d,
                              epoch_prev[d], epoch));
            end
          end else if (now_fine <= tod_prev[d]) begin
            error($sformatf("domain %0d time went from %0.3f to %0.3f ns without a step", d,
                            fine_to_ns(tod_prev[d] % ATW_FINE_PER_SEC),
                            fine_to_ns(now_fine % ATW_FINE_PER_SEC)));
          end
        end
        tod_prev[d] = now_fine;
        epoch_prev[d] = epoch;
        tod_prev_valid[d] = 1;
      end

      // Time error of domain 0 against the grandmaster at this cycle start
      if (gm != null && cycle % te_every == 0) begin
        real te;
        te = fine_to_ns(tod_fine(0) - gm.gm_time(edge_ns));
        te_last = te;
        if (te_active) begin
          real magnitude;
          magnitude = (te < 0.0) ? -te : te;
          if (magnitude > te_max) te_max = magnitude;
          te_sum += te;
          te_samples++;
          if (te_limit > 0.0 && magnitude > te_limit) begin
            te_violations++;
            if (te_violations <= 5) error($sformatf("domain 0 time error %0.2f ns beyond %0.1f ns", te, te_limit));
          end
        end
      end
    endfunction

    function void start_te(real limit);
      te_active = 1;
      te_max = 0.0;
      te_sum = 0.0;
      te_samples = 0;
      te_limit = limit;
      te_violations = 0;
    endfunction

    // ------------------------------------------------------------------
    // Ingress decode: peer delay responses and Sync pairing

    function void ingress_frame(int p, atw_bytes_t frame, atw_fine_t ts, longint sof_cycle);
      atw_parsed_t parsed;
      atw_msg_t msg;
      logic [15:0] seq;
      if (!atw_fcs_ok(frame)) return;
      parsed = atw_parse(frame);
      if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2 || parsed.ptp_avail < 34) return;
      msg = parsed.msg;
      if (int'(msg.length) > parsed.ptp_avail) return;
      seq = msg.seq;
      case (msg.msg_type)
        `ATW_MSG_PDELAY_RESP: begin
          if (msg.req_id != register_identity(p) || !pd_t1_cycle[p].exists(seq)) return;
          pd_resp_ids[p][seq] = {msg.req_id, msg.src_id};
          pd_resps[p][seq]++;
          pd_t4[p][seq] = ts;
          pd_one_step[p][seq] = !msg.flags[`ATW_FLAG_TWO_STEP];
          if (pd_one_step[p][seq]) begin
            pd_t2[p][seq] = atw_wts_to_fine(msg.origin);
            pd_exchange(p, seq, pd_t2[p][seq] + atw_ivl_to_fine(msg.corr));
          end else begin
            pd_t2[p][seq] = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(msg.corr);
          end
        end
        `ATW_MSG_PDELAY_RFU: begin
          if (!pd_t2[p].exists(seq) || pd_one_step[p][seq]) return;
          if ({msg.req_id, msg.src_id} != pd_resp_ids[p][seq]) return;
          pd_exchange(p, seq, atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(msg.corr));
        end
        `ATW_MSG_SYNC: if (p == slave_port) begin
          atw_fine_t t_in;
          atw_pending_t entry;
          logic [7:0] dom;
          int diff;
          dom = msg.domain_num;
          t_in = ts - atw_ivl_to_fine(asymmetry[p]);
          if (last_seq_valid.exists(dom) && last_seq_valid[dom] && msg.src_id == last_src[dom]) begin
            diff = int'(shortint'(seq - last_seq[dom]));
            if (diff <= 0) return;
          end
          last_seq_valid[dom] = 1;
          last_seq[dom] = seq;
          last_src[dom] = msg.src_id;
          if (!msg.flags[`ATW_FLAG_TWO_STEP]) begin
            accept(dom, atw_wts_to_fine(msg.origin), t_in, atw_ivl_t'(msg.corr), int'(msg.csro));
            pending_valid[dom] = 0;
          end else begin
            entry.src = msg.src_id;
            entry.seq = seq;
            entry.t_in = t_in;
            entry.corr = atw_ivl_t'(msg.corr);
            pending[dom] = entry;
            pending_valid[dom] = 1;
          end
        end
        `ATW_MSG_FOLLOW_UP: if (p == slave_port) begin
          atw_pending_t entry;
          logic [7:0] dom;
          dom = msg.domain_num;
          if (!pending_valid.exists(dom) || !pending_valid[dom]) return;
          entry = pending[dom];
          if (entry.seq != seq || entry.src != msg.src_id) return;
          accept(dom, atw_wts_to_fine(msg.origin), entry.t_in, entry.corr + atw_ivl_t'(msg.corr),
                 int'(msg.csro));
          pending_valid[dom] = 0;
        end
        default: ;
      endcase
    endfunction

    // Drop the peer delay results the design clears on a core or port reset
    function void clear_port_pdelay(int p);
      if (pd_model[p].delay_valid || pd_model[p].have_reference) pd_model[p].reset();
      pd_hist[p].delete();
      pd_later[p].delete();
      pd_t1_cycle[p].delete();
      pd_t1_phase[p].delete();
      pd_t2[p].delete();
      pd_t4[p].delete();
    endfunction

    function void clear_pdelay();
      for (int p = 0; p < NP; p++) clear_port_pdelay(p);
    endfunction

    // Drop the stored sequenceId and the pending Sync of every domain, as a
    // core reset or a reset of the slave port does
    function void clear_sync_pairing();
      pending_valid.delete();
      last_seq_valid.delete();
    endfunction

    function void pd_exchange(int p, logic [15:0] seq, atw_fine_t t3);
      atw_pd_state_t state;
      atw_fine_t t1;
      if (pd_resps[p][seq] == 1 && local_valid) begin
        int previous_eps;
        t1 = egress_ts(p, pd_t1_cycle[p][seq], pd_t1_phase[p][seq]);
        previous_eps = pd_model[p].ratio_valid ? pd_model[p].eps : 0;
        if (pd_model[p].exchange(t1, pd_t2[p][seq], t3, pd_t4[p][seq])) begin
          // The delay is published at once and the new ratio one divide later
          state.nrr_eps = previous_eps;
          state.mld = pd_model[p].delay;
          state.cycle = cycle;
          state.index = pd_states[p]++;
          pd_hist[p].push_back(state);
          pd_later[p].push_back(state);
          state.nrr_eps = pd_model[p].ratio_valid ? pd_model[p].eps : 0;
          state.index = pd_states[p]++;
          pd_hist[p].push_back(state);
          pd_later[p].push_back(state);
          while (pd_hist[p].size() > 6) void'(pd_hist[p].pop_front());
          while (pd_later[p].size() > 64) void'(pd_later[p].pop_front());
        end
        if (verbose) begin
          $display("%s: port %0d pdelay seq %0d t1 %0d t2 %0d t3 %0d t4 %0d (2^-16 ns) meanLinkDelay %0d nrr %0d k %0d",
                   name, p, seq, t1 >>> 16, pd_t2[p][seq] >>> 16, t3 >>> 16, pd_t4[p][seq] >>> 16,
                   pd_model[p].delay, pd_model[p].ratio_valid ? pd_model[p].eps : 0, pd_model[p].k);
        end
      end
      pd_t1_cycle[p].delete(seq);
      pd_t1_phase[p].delete(seq);
      pd_t2[p].delete(seq);
      pd_t4[p].delete(seq);
    endfunction

    function bit sync_pending(logic [7:0] dom);
      return pending_valid.exists(dom) && pending_valid[dom];
    endfunction

    function void accept(logic [7:0] dom, atw_fine_t origin, atw_fine_t t_in, atw_ivl_t corr,
                         int csro);
      atw_accepted_t entry;
      entry.t_in = t_in;
      entry.corr = corr;
      entry.csro = csro;
      entry.pd = pd_hist[slave_port];
      entry.pd_next = pd_states[slave_port];
      entry.cycle = cycle;
      entry.relayed = 0;
      accepted[dom][origin] = entry;
      if (accepted[dom].num() > 256) begin
        atw_fine_t oldest;
        void'(accepted[dom].first(oldest));
        accepted[dom].delete(oldest);
      end
    endfunction

    // ------------------------------------------------------------------
    // Egress decode: peer delay requests and relayed Follow_Up

    function void egress_frame(int p, atw_bytes_t frame, bit err, longint sof_cycle, int phase);
      atw_parsed_t parsed;
      atw_msg_t msg;
      logic [15:0] seq;
      parsed = atw_parse(frame);
      if (transit_src_mac != 0 && parsed.src_mac == transit_src_mac) return;
      if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2) begin
        if (local_cut(p, frame, err)) return;
        mac_check(p, frame, err);
        return;
      end
      if (err) return;
      if (!parsed.fcs_ok) begin
        error($sformatf("port %0d egress PTP frame with a bad FCS", p));
        return;
      end
      msg = parsed.msg;
      seq = msg.seq;

      // Check that no message goes out before CLOCK_ID is set or with another identity
      if (!clock_id_written || msg.src_id != port_identity(p)) begin
        error($sformatf("port %0d egress messageType %0d seq %0d sourcePortIdentity %h, CLOCK_ID %s", p,
                        msg.msg_type, seq, msg.src_id, clock_id_written ? "set" : "not yet set"));
      end

      // Keep own grandmaster domains away from the relay model
      if (gm_domain_index.exists(msg.domain_num) &&
          (msg.msg_type == `ATW_MSG_SYNC || msg.msg_type == `ATW_MSG_FOLLOW_UP)) begin
        gm_egress(p, msg, phase);
        return;
      end

      case (msg.msg_type)
        `ATW_MSG_PDELAY_REQ: begin
          // Abandon the open exchange, because a port has only one
          pd_t1_cycle[p].delete();
          pd_t1_phase[p].delete();
          pd_t2[p].delete();
          pd_t4[p].delete();
          pd_t1_cycle[p][seq] = sof_cycle;
          pd_t1_phase[p][seq] = phase;
          pd_resps[p][seq] = 0;
          pd_req_sent[p]++;
          pd_req_sof[p] = sof_cycle;
          pd_req_seq[p] = seq;
        end
        `ATW_MSG_SYNC: if (master_port[p]) begin
          eg_sync_cycle[p][{msg.domain_num, seq}] = sof_cycle;
          eg_sync_phase[p][{msg.domain_num, seq}] = phase;
        end
        `ATW_MSG_FOLLOW_UP: if (master_port[p]) relay_check(p, msg);
        default: ;
      endcase
    endfunction

    // Two-step grandmaster Follow_Up: whole ns of the Sync's domain departure in
    // preciseOriginTimestamp, the rest in correctionField, TLV fields zero
    function void gm_egress(int p, atw_msg_t msg, int phase);
      logic [23:0] key;
      logic [79:0] origin;
      atw_ivl_t corr;
      atw_ivl_t diff;
      key = {msg.domain_num, msg.seq};
      if (msg.msg_type == `ATW_MSG_SYNC) begin
        if (msg.flags[`ATW_FLAG_TWO_STEP]) begin
          eg_gm_departure[p][key] = tx_sof_tod[p][gm_domain_index[msg.domain_num]] +
                                    atw_ivl_to_fine(tx_lat[p]) + atw_fine_t'(phase) * PHASE_FINE;
        end
        return;
      end
      if (!eg_gm_departure[p].exists(key)) begin
        error($sformatf("port %0d grandmaster Follow_Up domain %0d seq %0d without a two-step Sync sent before it",
                        p, msg.domain_num, msg.seq));
        return;
      end
      atw_onestep_origin(eg_gm_departure[p][key], origin, corr);
      eg_gm_departure[p].delete(key);
      diff = atw_ivl_t'(msg.corr) - corr;
      gm_fu_checked++;
      if (msg.origin != origin || diff > TOLERANCE_LSB || diff < -TOLERANCE_LSB || msg.csro != 0 ||
          msg.gm_tbi != 0 || msg.gm_phase != 0 || msg.gm_freq != 0) begin
        gm_fu_failed++;
        error($sformatf("port %0d grandmaster Follow_Up domain %0d seq %0d origin %0d s %0d ns corr %0d csro %0d, model %0d s %0d ns corr %0d csro 0 (2^-16 ns)",
                        p, msg.domain_num, msg.seq, msg.origin[79:32], msg.origin[31:0],
                        atw_ivl_t'(msg.corr), int'(msg.csro), origin[79:32], origin[31:0], corr));
      end
    endfunction

    function void relay_check(int p, atw_msg_t msg);
      logic [23:0] key;
      atw_fine_t origin;
      atw_fine_t egress;
      atw_accepted_t entry;
      atw_ivl_t got;
      bit matched;
      string detail;
      origin = atw_wts_to_fine(msg.origin);
      key = {msg.domain_num, msg.seq};
      if (!eg_sync_cycle[p].exists(key)) begin
        error($sformatf("port %0d Follow_Up domain %0d seq %0d without a Sync sent before it", p,
                        msg.domain_num, msg.seq));
        return;
      end
      egress = egress_ts(p, eg_sync_cycle[p][key], eg_sync_phase[p][key]);
      eg_sync_cycle[p].delete(key);
      foreach (poisoned[i]) begin
        if (poisoned[i] == origin) begin
          error($sformatf("port %0d relayed the Follow_Up of a bad frame (seq %0d)", p, msg.seq));
          return;
        end
      end
      if (!accepted.exists(msg.domain_num) || !accepted[msg.domain_num].exists(origin)) begin
        relay_unknown++;
        error($sformatf("port %0d relayed Follow_Up domain %0d seq %0d whose Sync/Follow_Up pair the model did not accept",
                        p, msg.domain_num, msg.seq));
        return;
      end
      entry = accepted[msg.domain_num][origin];
      if (entry.relayed & (1 << p)) error($sformatf("port %0d relayed one Sync twice (seq %0d)", p, msg.seq));
      entry.relayed |= 1 << p;
      accepted[msg.domain_num][origin] = entry;
      if (!local_valid) return;

      // Any peer delay state of the last few exchanges may be in force, or
      // one published while the Follow_Up descriptor could still wait for its
      // pair job, which at 8 ports can outlast a Pdelay interval
      got = atw_ivl_t'(msg.corr);
      matched = 0;
      detail = "";
      foreach (pd_later[slave_port][i]) begin
        if (pd_later[slave_port][i].index >= entry.pd_next &&
            pd_later[slave_port][i].cycle <= entry.cycle +
            atw_class_inflight_window(`ATW_CLASS_SYNC, NP, `ATW_CLASS_FIFO_DEPTH)) begin
          entry.pd.push_back(pd_later[slave_port][i]);
        end
      end
      for (int i = entry.pd.size() - 1; i >= 0 && !matched; i--) begin
        int rr;
        atw_ivl_t model;
        atw_ivl_t diff;
        rr = atw_rate_ratio(entry.csro, entry.pd[i].nrr_eps);
        model = atw_relay_corr_spec(entry.corr, rr, entry.pd[i].nrr_eps, entry.pd[i].mld, egress,
                                    entry.t_in);
        diff = got - model;

        // Take a state only when both the correction and the rate offset are its own
        if (diff >= -TOLERANCE_LSB && diff <= TOLERANCE_LSB && msg.csro == rr) begin
          matched = 1;
        end else begin
          detail = {detail, $sformatf(" model %0.5f ns (diff %0d LSB, csro %0d)", real'(model) / 65536.0,
                                      diff, rr)};
        end
      end
      relay_checked++;
      relay_checked_dom[msg.domain_num]++;
      if (!matched) begin
        relay_failed++;
        relay_failed_dom[msg.domain_num]++;
        error($sformatf("port %0d relayed correction %0.5f ns with csro %0d:%s%s", p, real'(got) / 65536.0,
                        int'(msg.csro), detail, (entry.pd.size() == 0) ? " no peer delay exchange completed" : ""));
        $display("%s: relay inputs (2^-16 ns) ingress %0d egress %0d received corr %0d csro %0d, sent csro %0d, newest D %0d n %0d",
                 name, entry.t_in >>> 16, egress >>> 16, entry.corr, entry.csro, int'(msg.csro),
                 (entry.pd.size() > 0) ? entry.pd[$].mld : 0, (entry.pd.size() > 0) ? entry.pd[$].nrr_eps : 0);
      end
    endfunction

    // ------------------------------------------------------------------
    // MAC TX frames at the PHY: unchanged, in order, or cut by a reset

    // A local frame cut by a port reset too early to parse: it ended with err
    // after a reset met it, no MAC frame to be cut starts with its bytes, and
    // the bytes before the eof beat begin the PTP destination address
    function bit local_cut(int p, atw_bytes_t frame, bit err);
      logic [47:0] dest;
      if (!err || (tx_cut_cycle[p] < 0 && !tx_cut_requested[p])) return 0;
      if (mac_expect[p].size() > 0 && mac_expect[p][0].may_cut &&
          mac_prefix(frame, mac_expect[p][0].data)) begin
        return 0;
      end
      dest = `ATW_PTP_DA;
      for (int i = 0; i < frame.size() - 2 && i < 6; i++) begin
        if (frame[i] != dest[8*(5-i)+:8]) return 0;
      end
      local_frames_cut[p]++;
      return 1;
    endfunction

    // The bytes of a frame cut with err, all but its eof beat, begin the expected frame
    function bit mac_prefix(atw_bytes_t frame, atw_bytes_t expected);
      if (frame.size() > expected.size()) return 0;
      for (int i = 0; i < frame.size() - 2; i++) begin
        if (frame[i] != expected[i]) return 0;
      end
      return 1;
    endfunction

    function void mac_check(int p, atw_bytes_t frame, bit err);
      atw_mac_frame expected;
      bit same;
      while (mac_expect[p].size() > 0) begin
        expected = mac_expect[p][0];
        same = 1;
        if (!err && frame.size() != expected.data.size()) same = 0;
        if (frame.size() > expected.data.size()) same = 0;
        for (int i = 0; i < frame.size() - (err ? 2 : 0) && same; i++) begin
          if (i < expected.data.size() && frame[i] != expected.data[i]) same = 0;
        end
        if (same || !expected.may_cut) break;
        void'(mac_expect[p].pop_front());
        mac_frames_cut[p]++;
      end
      if (mac_expect[p].size() == 0) begin
        error($sformatf("port %0d PHY TX non-PTP frame of %0d bytes (err %0b, first bytes %h %h %h %h %h %h) that the MAC did not send; it matches the last frame offered (%0d bytes) up to byte %0d",
                        p, frame.size(), err, frame[0], frame[1], frame[2], frame[3], frame[4], frame[5],
                        last_offered_size(p), last_offered_match(p, frame)));
        return;
      end
      void'(mac_expect[p].pop_front());
      if (!same) begin
        int first_diff;
        first_diff = -1;
        for (int i = 0; i < frame.size() && i < expected.data.size() && first_diff < 0; i++) begin
          if (frame[i] != expected.data[i]) first_diff = i;
        end
        error($sformatf("port %0d PHY TX frame of %0d bytes (err %0b) differs from the MAC TX frame of %0d bytes, first at byte %0d",
                        p, frame.size(), err, expected.data.size(), first_diff));
      end else if (err) begin
        if (!expected.may_cut) error($sformatf("port %0d MAC frame ended with err", p));
        mac_frames_cut[p]++;
      end else begin
        mac_frames_checked[p]++;
      end
    endfunction

    function void report();
      $display("%s: errors %0d, relay checked %0d failed %0d, steps %0d", name, errors + apb.errors,
               relay_checked, relay_failed, steps_seen[0]);
      if (gm_domain_index.num() > 0) begin
        $display("%s: grandmaster Follow_Ups checked %0d failed %0d", name, gm_fu_checked, gm_fu_failed);
      end
      for (int p = 0; p < NP; p++) begin
        if (rx_frames[p] + tx_frames[p] + mac_frames_sent[p] == 0) continue;
        $display("%s port %0d: PHY RX %0d, PHY TX %0d (err %0d, local cut %0d), MAC TX %0d checked %0d cut %0d, ingress timestamps %0d",
                 name, p, rx_frames[p], tx_frames[p], tx_err_frames[p], local_frames_cut[p], mac_frames_sent[p],
                 mac_frames_checked[p], mac_frames_cut[p], ts_checked[p]);
      end
    endfunction

    function int total_errors();
      return errors + apb.errors;
    endfunction

    // Frame helpers for the tests, kept in the class so that each is compiled
    // once and not into every task that calls it

    // messageType of a good layer-2 PTP frame, -1 for any other frame
    function int frame_type(atw_bytes_t frame);
      atw_parsed_t parsed;
      if (frame.size() < 20 || !atw_fcs_ok(frame)) return -1;
      parsed = atw_parse(frame);
      if (!parsed.is_ptp || parsed.encap != ATW_ENC_L2) return -1;
      return int'(parsed.msg.msg_type);
    endfunction

    function atw_msg_t frame_msg(atw_bytes_t frame);
      atw_parsed_t parsed;
      parsed = atw_parse(frame);
      return parsed.msg;
    endfunction

    function atw_rx_reason_e frame_reason(atw_bytes_t frame, bit err, atw_rx_cfg_t cfg);
      return atw_rx_check(frame, err, cfg);
    endfunction

    function atw_bytes_t frame_from(atw_msg_t msg, logic [47:0] src_mac);
      atw_frame_cfg_t cfg;
      cfg = atw_frame_default(ATW_ENC_L2);
      cfg.src_mac = src_mac;
      return atw_frame_bytes(msg, cfg);
    endfunction
  endclass

endpackage
