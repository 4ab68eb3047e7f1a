// Oscillators, links and PTP node models

`timescale 1ps / 1fs
`include "atw_defs.vh"

package atw_model_pkg;
  import atw_ref_pkg::*;

  typedef enum int {
    FAULT_TRUNCATE,
    FAULT_FCS,
    FAULT_DUPLICATE,
    FAULT_DELAY_SYNC,
    FAULT_DROP,
    FAULT_REORDER,
    FAULT_ROGUE_STEPS,
    FAULT_SECOND_RESPONDER,
    FAULT_LIAR,
    FAULT_FU_LATE,
    FAULT_RESP_LATE
  } atw_fault_e;

  localparam int NUM_FAULTS = 11;
  localparam real FINE_PER_NS = 4294967296.0;

  // Trigger on every frame put in a model mailbox. A blocking get() on a
  // mailbox in a class is polled in every evaluation of the model, and a
  // wait on this package event is scheduled as a static trigger.
  event wire_frame_put;

  function automatic real now_ns();
    return $realtime / 1000.0;
  endfunction

  // End the run at its first error when +STOP_ON_ERROR is given, because a
  // mutant run needs only the verdict
  function automatic void stop_on_error(string text);
    if ($test$plusargs("STOP_ON_ERROR")) $fatal(1, text);
  endfunction

  function automatic real urand();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real fine_to_ns(atw_fine_t value);
    return real'(value) / FINE_PER_NS;
  endfunction

  function automatic atw_fine_t ns_to_fine(real ns);
    return atw_fine_t'(longint'(ns * FINE_PER_NS));
  endfunction

  // Wait until a true time in nanoseconds
  task automatic wait_until_ns(real t_ns);
    real delta;
    delta = t_ns - now_ns();
    if (delta > 0.0) #(delta * 1ns);
  endtask

  // ------------------------------------------------------------------
  // Oscillator with a frequency offset and a linear drift

  class atw_osc;
    real nominal_ns;
    real ppm;
    real drift;
    real segment_ns;
    real segment_elapsed;
    atw_fine_t base;

    function new(real ppm_value = 0.0, real drift_ppm_per_s = 0.0, real nominal = 12.5);
      nominal_ns = nominal;
      ppm = ppm_value;
      drift = drift_ppm_per_s;
      segment_ns = 0.0;
      segment_elapsed = 0.0;
      base = 0;
    endfunction

    function real ppm_at(real t_ns);
      return ppm + drift * (t_ns - segment_ns) * 1.0e-9;
    endfunction

    function real elapsed_ns(real t_ns);
      real dt;
      dt = t_ns - segment_ns;
      return segment_elapsed + dt + 1.0e-6 * (ppm * dt + 0.5 * drift * 1.0e-9 * dt * dt);
    endfunction

    // Start a new segment at the present time
    function void rebase();
      real t;
      t = now_ns();
      segment_elapsed = elapsed_ns(t);
      ppm = ppm_at(t);
      segment_ns = t;
    endfunction

    function void set_freq_ppm(real value);
      rebase();
      ppm = value;
    endfunction

    function void set_drift(real ppm_per_s);
      rebase();
      drift = ppm_per_s;
    endfunction

    function void set_time(logic [47:0] sec, real ns);
      base = atw_fine_t'(sec) * ATW_FINE_PER_SEC + ns_to_fine(ns) - ns_to_fine(elapsed_ns(now_ns()));
    endfunction

    function real period_ns(real t_ns);
      return nominal_ns / (1.0 + 1.0e-6 * ppm_at(t_ns));
    endfunction

    function atw_fine_t local_fine(real t_ns);
      return base + ns_to_fine(elapsed_ns(t_ns));
    endfunction

    // True time at which the elapsed local time reaches a target
    function real true_at_elapsed(real target);
      real t;
      t = segment_ns + (target - segment_elapsed) / (1.0 + 1.0e-6 * ppm);
      for (int i = 0; i < 3; i++) begin
        t = t + (target - elapsed_ns(t)) / (1.0 + 1.0e-6 * ppm_at(t));
      end
      return t;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Frames on a wire

  class atw_wire_frame;
    atw_bytes_t data;
    bit done;
    bit err;
    bit bad;
    real depart_ns;
    real arrive_ns;
    real extra_ns;
    real start_byte_ns;
    int id;

    // A PHY RX adapter leaves the frame without its eof after stop_beats
    // beats (0 for the whole frame) and waits stop_idle cycles before the
    // next frame, whose sof then cuts it
    int stop_beats;
    int stop_idle;

    // The adapter gives the frame one beat in every cycle, as the interface
    // specification has PHY RX at 1 Gb/s, in place of the wire's byte time
    bit dense;

    function new();
      done = 0;
      err = 0;
      bad = 0;
      extra_ns = 0.0;
      stop_beats = 0;
      stop_idle = 0;
      dense = 0;
    endfunction
  endclass

  class atw_wire;
    string name;
    real delay_ns;
    real pdv_ns;
    bit speed_1g;
    bit up;
    bit to_model;
    real free_ns;
    int frames;
    atw_wire_frame stream[$];
    mailbox #(atw_wire_frame) mbx;

    function new(string wire_name);
      name = wire_name;
      delay_ns = 100.0;
      pdv_ns = 0.0;
      speed_1g = 1;
      up = 1;
      to_model = 0;
      free_ns = 0.0;
      frames = 0;
      mbx = new();
    endfunction

    function real byte_ns();
      return speed_1g ? 8.0 : 80.0;
    endfunction

    // Begin a frame at its reference plane departure time
    function void start(atw_wire_frame f);
      f.id = frames++;
      f.start_byte_ns = byte_ns();
      f.arrive_ns = f.depart_ns + delay_ns + pdv_ns * urand() + f.extra_ns;
      if (f.arrive_ns < free_ns) f.arrive_ns = free_ns;
      if (up && !to_model) stream.push_back(f);
    endfunction

    function void finish(atw_wire_frame f);
      f.done = 1;

      // Time a frame that spans a speed change at the faster rate. The PHY TX
      // adapter paces the frame itself, and a free time from the slower rate
      // would hold every later frame back and make its arrival late.
      free_ns = f.arrive_ns + real'(f.data.size() + 20)
          * ((f.start_byte_ns < byte_ns()) ? f.start_byte_ns : byte_ns());
      if (up && to_model) begin
        void'(mbx.try_put(f));
        ->wire_frame_put;
      end
    endfunction
  endclass

  // Both directions of one link; down runs from the grandmaster side
  class atw_link;
    string name;
    atw_wire down;
    atw_wire up;
    real mean_ns;
    real asymmetry_ns;

    function new(string link_name);
      name = link_name;
      down = new({link_name, ".down"});
      up = new({link_name, ".up"});
      set_delay(100.0, 0.0);
    endfunction

    // Asymmetry is positive when the downstream delay is longer
    function void set_delay(real mean, real asymmetry);
      mean_ns = mean;
      asymmetry_ns = asymmetry;
      down.delay_ns = mean + asymmetry;
      up.delay_ns = mean - asymmetry;
    endfunction

    function void set_pdv(real ns);
      down.pdv_ns = ns;
      up.pdv_ns = ns;
    endfunction

    function void set_speed(bit speed_1g);
      down.speed_1g = speed_1g;
      up.speed_1g = speed_1g;
    endfunction

    function void set_up(bit link_up);
      down.up = link_up;
      up.up = link_up;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // PTP node model: one port, peer delay responder and initiator

  class atw_node;
    string name;
    atw_osc osc;
    logic [63:0] clock_id;
    logic [47:0] mac;
    atw_wire tx_wire;
    atw_wire rx_wire;
    int errors;
    bit verbose;

    // Peer delay
    bit one_step_resp;
    real turnaround_ns;
    bit initiate_pdelay;
    real pdelay_interval_ns;
    logic [15:0] pd_seq;
    real link_mean_ns;
    atw_nrr_window nrr;
    int pd_checked;
    real pd_tolerance_ns;
    atw_fine_t pd_t1[logic [15:0]];
    atw_fine_t pd_t2[logic [15:0]];
    atw_fine_t pd_t4[logic [15:0]];
    bit pd_one_step[logic [15:0]];
    int pd_resp_count[logic [15:0]];

    // Faults
    int inject_left[NUM_FAULTS];
    real sync_delay_ns;
    real late_ns;
    atw_ivl_t liar_ivl;
    logic [63:0] second_id;
    atw_wire_frame held;
    int bad_sent;
    atw_fine_t poisoned[$];

    function new(string node_name, logic [63:0] id);
      name = node_name;
      clock_id = id;
      mac = {8'h02, id[39:0]};
      osc = new();
      errors = 0;
      verbose = 0;
      one_step_resp = 0;
      turnaround_ns = 2000.0;
      initiate_pdelay = 0;
      pdelay_interval_ns = 1.0e6;
      pd_seq = 16'd100;
      link_mean_ns = 0.0;
      nrr = new(8);
      pd_checked = 0;
      pd_tolerance_ns = 2.5;
      foreach (inject_left[i]) inject_left[i] = 0;
      sync_delay_ns = 10000.0;
      late_ns = 20000.0;
      liar_ivl = 0;
      second_id = id ^ 64'h0000_0000_00FF_0000;
      held = null;
      bad_sent = 0;
    endfunction

    function void error(string text);
      errors++;
      $display("ERROR %s: %s", name, text);
      stop_on_error(text);
    endfunction

    function void inject(atw_fault_e kind, int count);
      inject_left[kind] += count;
      $display("%s: inject %s x%0d", name, kind.name(), count);
    endfunction

    function void set_liar(real offset_ns);
      liar_ivl = atw_ivl_t'(longint'(offset_ns * 65536.0));
    endfunction

    function bit take_fault(atw_fault_e kind);
      if (inject_left[kind] > 0) begin
        inject_left[kind]--;
        return 1;
      end
      return 0;
    endfunction

    function logic [79:0] port_id();
      return {clock_id, 16'd1};
    endfunction

    function atw_msg_t new_msg(logic [3:0] msg_type);
      atw_msg_t msg;
      msg = atw_msg_default(msg_type);
      msg.src_id = port_id();
      return msg;
    endfunction

    function atw_bytes_t frame_of(atw_msg_t msg);
      atw_frame_cfg_t cfg;
      cfg = atw_frame_default(ATW_ENC_L2);
      cfg.src_mac = mac;
      return atw_frame_bytes(msg, cfg);
    endfunction

    // Cut a frame inside the PTP message and give it a good FCS, so only
    // the length check can reject it
    function atw_bytes_t truncate(atw_bytes_t frame, int keep);
      atw_bytes_t body;
      for (int i = 0; i < keep && i < frame.size() - 4; i++) body.push_back(frame[i]);
      return atw_fcs_append(body);
    endfunction

    // Put a frame on the wire when it is free; returns the departure time
    task automatic send_raw(atw_bytes_t frame, bit bad, real extra_ns, output real depart);
      atw_wire_frame f;

      // Wait again when another sender of this node took the wire first
      while (now_ns() + 0.001 < tx_wire.free_ns - tx_wire.delay_ns) begin
        wait_until_ns(tx_wire.free_ns - tx_wire.delay_ns);
      end
      f = new();
      f.data = frame;
      f.bad = bad;
      f.extra_ns = extra_ns;
      f.depart_ns = now_ns();
      depart = f.depart_ns;
      tx_wire.start(f);
      tx_wire.finish(f);
    endtask

    // Send with any pending fault applied; good is cleared for a frame that
    // the receiver must reject
    virtual task automatic send(atw_msg_t msg, output real depart, output bit good);
      atw_bytes_t frame;
      real extra;
      bit bad;
      real ignored;
      frame = frame_of(msg);
      extra = 0.0;
      bad = 0;
      good = 1;
      depart = now_ns();
      if (take_fault(FAULT_DROP)) begin
        good = 0;
        return;
      end
      if (msg.msg_type == `ATW_MSG_SYNC && take_fault(FAULT_DELAY_SYNC)) extra = sync_delay_ns;
      if (take_fault(FAULT_FCS)) begin
        frame[frame.size()-1] ^= 8'h5A;
        bad = 1;
      end else if (take_fault(FAULT_TRUNCATE)) begin
        frame = truncate(frame, (msg.msg_type == `ATW_MSG_SYNC) ? 14 + 20 : 14 + 50);
        bad = 1;
      end
      if (bad) begin
        good = 0;
        bad_sent++;
      end
      if (take_fault(FAULT_REORDER)) begin
        atw_wire_frame f;
        f = new();
        f.data = frame;
        f.bad = bad;
        held = f;
        good = 0;
        return;
      end
      send_raw(frame, bad, extra, depart);
      if (held != null) begin
        atw_wire_frame f;
        f = held;
        held = null;
        #(1000ns);
        send_raw(f.data, f.bad, 0.0, ignored);
      end
      if (take_fault(FAULT_DUPLICATE)) begin
        #(2000ns);
        send_raw(frame, bad, 0.0, ignored);
      end
    endtask

    // Receive loop
    task automatic run_rx();
      atw_wire_frame f;
      forever begin
        while (rx_wire.mbx.num() == 0) @(wire_frame_put);
        rx_wire.mbx.get(f);
        wait_until_ns(f.arrive_ns + real'(f.data.size()) * rx_wire.byte_ns());
        if (!f.err && atw_fcs_ok(f.data)) begin
          atw_parsed_t parsed;
          parsed = atw_parse(f.data);
          if (parsed.is_ptp) handle(parsed.msg, osc.local_fine(f.arrive_ns));
        end
      end
    endtask

    virtual task automatic handle(atw_msg_t msg, atw_fine_t t_rx);
      case (msg.msg_type)
        `ATW_MSG_PDELAY_REQ: fork
          respond(msg, t_rx, 0);
          if (take_fault(FAULT_SECOND_RESPONDER)) respond(msg, t_rx, 1);
        join_none
        `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU: initiator_rx(msg, t_rx);
        default: receive(msg, t_rx);
      endcase
    endtask

    virtual task automatic receive(atw_msg_t msg, atw_fine_t t_rx);
    endtask

    // Answer a Pdelay_Req, two-step or one-step
    task automatic respond(atw_msg_t req, atw_fine_t t2, bit second);
      atw_msg_t resp;
      atw_msg_t rfu;
      real depart;
      bit good;
      logic [79:0] wts;
      #((turnaround_ns + (second ? 700.0 : 0.0)) * 1ns);
      if (!second && take_fault(FAULT_RESP_LATE)) #(late_ns * 1ns);
      resp = new_msg(`ATW_MSG_PDELAY_RESP);
      if (second) resp.src_id = {second_id, 16'd1};
      resp.seq = req.seq;
      resp.req_id = req.src_id;
      wts = atw_fine_to_wts(t2);
      resp.origin = wts;
      if (one_step_resp) begin
        atw_fine_t t3;
        resp.flags[`ATW_FLAG_TWO_STEP] = 1'b0;
        t3 = osc.local_fine(now_ns());
        resp.corr = atw_fine_to_ivl(t3 - atw_wts_to_fine(wts));
        send(resp, depart, good);
        return;
      end
      resp.flags[`ATW_FLAG_TWO_STEP] = 1'b1;
      resp.corr = atw_fine_to_ivl(t2 - atw_wts_to_fine(wts));
      send(resp, depart, good);
      #(1500ns);
      rfu = new_msg(`ATW_MSG_PDELAY_RFU);
      rfu.src_id = resp.src_id;
      rfu.seq = req.seq;
      rfu.req_id = req.src_id;
      begin
        atw_fine_t t3;
        t3 = osc.local_fine(depart);
        wts = atw_fine_to_wts(t3);
        rfu.origin = wts;
        rfu.corr = atw_fine_to_ivl(t3 - atw_wts_to_fine(wts));
      end
      send(rfu, depart, good);
    endtask

    // Initiator: measure the DUT responder against the true link delay
    task automatic run_pdelay();
      atw_msg_t req;
      real depart;
      bit good;
      forever begin
        #(pdelay_interval_ns * (0.9 + 0.2 * urand()) * 1ns);
        pd_seq++;
        req = new_msg(`ATW_MSG_PDELAY_REQ);
        req.seq = pd_seq;
        send(req, depart, good);
        pd_t1[pd_seq] = osc.local_fine(depart);
        pd_resp_count[pd_seq] = 0;
      end
    endtask

    function void initiator_rx(atw_msg_t msg, atw_fine_t t_rx);
      logic [15:0] seq;
      atw_fine_t t2;
      atw_fine_t t3;
      seq = msg.seq;
      if (msg.req_id != port_id() || !pd_t1.exists(seq)) return;
      if (msg.msg_type == `ATW_MSG_PDELAY_RESP) begin
        pd_resp_count[seq]++;
        pd_t4[seq] = t_rx;
        pd_one_step[seq] = !msg.flags[`ATW_FLAG_TWO_STEP];
        pd_t2[seq] = atw_wts_to_fine(msg.origin);
        if (pd_one_step[seq]) begin
          t3 = pd_t2[seq] + atw_ivl_to_fine(msg.corr);
          finish_exchange(seq, pd_t2[seq], t3);
        end else begin
          pd_t2[seq] = pd_t2[seq] + atw_ivl_to_fine(msg.corr);
        end
      end else if (pd_t2.exists(seq) && !pd_one_step[seq]) begin
        t3 = atw_wts_to_fine(msg.origin) + atw_ivl_to_fine(msg.corr);
        finish_exchange(seq, pd_t2[seq], t3);
      end
    endfunction

    function void finish_exchange(logic [15:0] seq, atw_fine_t t2, atw_fine_t t3);
      atw_ivl_t mld;
      real mld_ns;
      real expected;
      if (pd_resp_count[seq] != 1) return;
      nrr.push(t3, pd_t4[seq]);
      mld = atw_mean_link_delay(pd_t1[seq], t2, t3, pd_t4[seq], nrr.eps());
      mld_ns = real'(mld) / 65536.0;
      expected = link_mean_ns * (1.0 + 1.0e-6 * osc.ppm_at(now_ns()));
      if (nrr.t3_queue.size() >= 2) begin
        pd_checked++;
        if (mld_ns - expected > pd_tolerance_ns || expected - mld_ns > pd_tolerance_ns) begin
          error($sformatf("DUT responder: meanLinkDelay %0.3f ns from its timestamps, link %0.3f ns",
                          mld_ns, expected));
        end
      end
      pd_t1.delete(seq);
      pd_t2.delete(seq);
      pd_t4.delete(seq);
    endfunction

    virtual task automatic run();
      fork
        run_rx();
        if (initiate_pdelay) run_pdelay();
      join_none
    endtask
  endclass

  // ------------------------------------------------------------------
  // Grandmaster

  class atw_gm extends atw_node;
    real sync_interval_ns;
    real announce_interval_ns;
    real follow_up_gap_ns;
    logic [7:0] log_sync;
    logic [7:0] log_announce;
    logic [7:0] domain_num;
    logic [7:0] prio1;
    logic [7:0] prio2;
    logic [31:0] quality;
    logic [15:0] steps_removed;
    bit two_step;
    bit enabled;
    bit ptp_timescale;
    logic [15:0] sync_seq;
    logic [15:0] announce_seq;
    int syncs_sent;
    atw_fine_t good_origins[$];

    function new(string node_name, logic [63:0] id);
      super.new(node_name, id);
      sync_interval_ns = 122070.3125;
      announce_interval_ns = 976562.5;
      follow_up_gap_ns = 4000.0;
      log_sync = -8'sd13;
      log_announce = -8'sd10;
      domain_num = 0;
      prio1 = 8'd100;
      prio2 = 8'd100;
      quality = 32'h06_21_4E5D;
      steps_removed = 0;
      two_step = 1;
      enabled = 1;
      ptp_timescale = 1;
      sync_seq = 16'd1000;
      announce_seq = 16'd0;
      syncs_sent = 0;
    endfunction

    function void set_freq_ppm(real value);
      osc.set_freq_ppm(value);
    endfunction

    // Time base near the PTP epoch of today or any value
    function void set_timescale(logic [47:0] sec, real ns);
      osc.set_time(sec, ns);
    endfunction

    function atw_fine_t gm_time(real t_ns);
      return osc.local_fine(t_ns);
    endfunction

    task automatic send_sync();
      atw_msg_t sync_msg;
      atw_msg_t follow_up;
      atw_fine_t origin;
      logic [79:0] wts;
      real depart;
      bit good_sync;
      bit good_fu;
      bit late;
      sync_seq++;
      sync_msg = new_msg(`ATW_MSG_SYNC);
      sync_msg.domain_num = domain_num;
      sync_msg.seq = sync_seq;
      sync_msg.log_int = log_sync;
      late = take_fault(FAULT_FU_LATE);
      if (!two_step) begin
        sync_msg.flags[`ATW_FLAG_TWO_STEP] = 1'b0;
        sync_msg.fu_tlv = 1;
        // Take the origin once the wire is free, because send() waits for it
        wait_until_ns(tx_wire.free_ns - tx_wire.delay_ns);
        origin = osc.local_fine(now_ns());
        wts = atw_fine_to_wts(origin);
        sync_msg.origin = wts;
        sync_msg.corr = atw_fine_to_ivl(origin - atw_wts_to_fine(wts)) + liar_ivl;
        send(sync_msg, depart, good_sync);
        if (good_sync) good_origins.push_back(atw_wts_to_fine(wts));
        syncs_sent++;
        return;
      end
      send(sync_msg, depart, good_sync);
      origin = osc.local_fine(depart);
      syncs_sent++;
      follow_up = new_msg(`ATW_MSG_FOLLOW_UP);
      follow_up.domain_num = domain_num;
      follow_up.seq = sync_seq;
      follow_up.log_int = log_sync;
      wts = atw_fine_to_wts(origin);
      follow_up.origin = wts;
      follow_up.corr = atw_fine_to_ivl(origin - atw_wts_to_fine(wts)) + liar_ivl;
      if (late) begin
        // The Follow_Up goes out after the next Sync
        fork
          begin
            atw_msg_t held_fu;
            real fu_depart;
            bit fu_good;
            held_fu = follow_up;
            #((sync_interval_ns + follow_up_gap_ns) * 1ns);
            send(held_fu, fu_depart, fu_good);
          end
        join_none
        return;
      end
      #(follow_up_gap_ns * 1ns);
      send(follow_up, depart, good_fu);
      if (good_sync && good_fu) good_origins.push_back(atw_wts_to_fine(wts));
      else poisoned.push_back(atw_wts_to_fine(wts));
      while (good_origins.size() > 4096) void'(good_origins.pop_front());
    endtask

    task automatic send_announce();
      atw_msg_t msg;
      real depart;
      bit good;
      announce_seq++;
      msg = new_msg(`ATW_MSG_ANNOUNCE);
      msg.domain_num = domain_num;
      msg.seq = announce_seq;
      msg.log_int = log_announce;
      // Announce the ARB timescale with an internal oscillator as a Working Clock grandmaster
      msg.flags[3] = ptp_timescale;
      msg.utc_offset = 16'd37;
      msg.prio1 = prio1;
      msg.quality = quality;
      msg.prio2 = prio2;
      msg.gm_id = clock_id;
      msg.steps = take_fault(FAULT_ROGUE_STEPS) ? 16'd255 : steps_removed;
      msg.time_source = ptp_timescale ? 8'h20 : 8'hA0;
      msg.trace_len = 1;
      msg.trace[0] = clock_id;
      send(msg, depart, good);
    endtask

    task automatic run_sync();
      real next;
      next = osc.elapsed_ns(now_ns()) + 5000.0;
      forever begin
        wait_until_ns(osc.true_at_elapsed(next));
        if (enabled) send_sync();
        next += sync_interval_ns;
      end
    endtask

    task automatic run_announce();
      real next;
      next = osc.elapsed_ns(now_ns()) + 2000.0;
      forever begin
        wait_until_ns(osc.true_at_elapsed(next));
        if (enabled) send_announce();
        next += announce_interval_ns;
      end
    endtask

    virtual task automatic run();
      super.run();
      fork
        run_sync();
        run_announce();
      join_none
    endtask
  endclass

  // ------------------------------------------------------------------
  // Link partner at the tail of the line

  class atw_partner extends atw_node;
    int syncs_seen;
    int follow_ups_seen;
    int announces_seen;
    logic [15:0] last_steps;
    int domain_announces[logic [7:0]];
    bit domain_timescale[logic [7:0]];

    function new(string node_name, logic [63:0] id);
      super.new(node_name, id);
      initiate_pdelay = 1;
      syncs_seen = 0;
      follow_ups_seen = 0;
      announces_seen = 0;
      last_steps = 0;
    endfunction

    virtual task automatic receive(atw_msg_t msg, atw_fine_t t_rx);
      case (msg.msg_type)
        `ATW_MSG_SYNC: syncs_seen++;
        `ATW_MSG_FOLLOW_UP: follow_ups_seen++;
        `ATW_MSG_ANNOUNCE: begin
          announces_seen++;
          last_steps = msg.steps;
          domain_announces[msg.domain_num]++;
          domain_timescale[msg.domain_num] = msg.flags[3];
        end
        default: ;
      endcase
    endtask
  endclass

endpackage
