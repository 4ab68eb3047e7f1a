// Frame storm on the model nodes

`timescale 1ps / 1fs
`include "atw_defs.vh"

package atw_storm_pkg;
  import atw_ref_pkg::*;
  import atw_model_pkg::*;

  typedef enum int {
    STORM_NONE,
    STORM_FCS,
    STORM_TRUNCATE,
    STORM_VERSION,
    STORM_TYPE,
    STORM_LENGTH,
    STORM_DOMAIN,
    STORM_SDO,
    STORM_RESERVED,
    STORM_DUPLICATE,
    STORM_ROGUE
  } atw_storm_kind_e;

  localparam int STORM_KINDS = 11;
  localparam int PTP_FIRST = 14;

  // A spoiled Sync, Follow_Up or Pdelay message carries 1 ms more in its
  // correctionField, so any servo sample made from it is 1 ms off
  localparam real STORM_POISON_NS = 1.0e6;
  localparam atw_ivl_t STORM_POISON = 64'sd1_000_000 <<< 16;

  class atw_storm;
    string name;
    bit active;
    int corrupt_pct;
    int sync_delay_pct;
    real sync_delay_max_ns;
    int resp_delay_pct;
    real resp_delay_min_ns;
    real resp_delay_max_ns;
    real duplicate_gap_ns;
    bit to_initiator;
    atw_rx_cfg_t rx_cfg;

    // Tallies of what was sent
    int timing_frames;
    int requests;
    int kinds[STORM_KINDS];
    int reasons[atw_rx_reason_e];
    int by_type[int];
    int delayed_syncs;
    int delayed_resps;
    int duplicate_syncs;
    int duplicate_follow_ups;
    int duplicate_requests;
    int rogue_announces;
    int errors;
    atw_node sender;

    // Neighbour restart between a Sync and its Follow_Up
    int restarts;
    bit restart_armed;
    logic [15:0] restart_seq;
    atw_fine_t restart_origins[$];

    function new(string storm_name);
      name = storm_name;
      active = 0;
      corrupt_pct = 10;
      sync_delay_pct = 5;
      sync_delay_max_ns = 10000.0;
      resp_delay_pct = 5;
      resp_delay_min_ns = 1000.0;
      resp_delay_max_ns = 10000.0;
      duplicate_gap_ns = 2000.0;
      to_initiator = 1;
      rx_cfg = atw_rx_cfg_default();
      timing_frames = 0;
      requests = 0;
      foreach (kinds[k]) kinds[k] = 0;
      delayed_syncs = 0;
      delayed_resps = 0;
      duplicate_syncs = 0;
      duplicate_follow_ups = 0;
      duplicate_requests = 0;
      rogue_announces = 0;
      errors = 0;
      sender = null;
      restarts = 0;
      restart_armed = 0;
    endfunction

    function int reason_count(atw_rx_reason_e reason);
      return reasons.exists(reason) ? reasons[reason] : 0;
    endfunction

    function bit is_timing(logic [3:0] msg_type);
      case (msg_type)
        `ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP, `ATW_MSG_PDELAY_REQ, `ATW_MSG_PDELAY_RESP,
        `ATW_MSG_PDELAY_RFU, `ATW_MSG_ANNOUNCE: return 1;
        default: return 0;
      endcase
    endfunction

    // One in corrupt_pct frames is spoiled, by a kind drawn evenly
    function atw_storm_kind_e pick(logic [3:0] msg_type);
      atw_storm_kind_e choices[$];
      if ($urandom_range(99) >= corrupt_pct) return STORM_NONE;
      choices = '{STORM_FCS, STORM_TRUNCATE, STORM_VERSION, STORM_TYPE, STORM_LENGTH, STORM_DOMAIN,
                  STORM_SDO, STORM_RESERVED, STORM_DUPLICATE};
      if (msg_type == `ATW_MSG_ANNOUNCE) choices.push_back(STORM_ROGUE);
      return choices[$urandom_range(choices.size() - 1)];
    endfunction

    // Patch one byte of the PTP message and give the frame a good FCS again
    function atw_bytes_t patch(atw_bytes_t frame, int offset, byte unsigned value, byte unsigned mask);
      atw_bytes_t body;
      for (int i = 0; i < frame.size() - 4; i++) body.push_back(frame[i]);
      body[PTP_FIRST+offset] = (body[PTP_FIRST+offset] & ~mask) | (value & mask);
      return atw_fcs_append(body);
    endfunction

    function atw_bytes_t spoil(atw_node node, atw_msg_t msg, atw_storm_kind_e kind);
      atw_bytes_t frame;
      int length;
      length = atw_msg_length(msg);
      frame = node.frame_of(msg);
      case (kind)
        STORM_FCS: frame[frame.size()-1] ^= 8'h5A;
        STORM_TRUNCATE: frame = node.truncate(frame, PTP_FIRST + $urandom_range(length - 1, 8));
        STORM_VERSION: frame = patch(frame, 1, 8'h03, 8'h0F);
        STORM_TYPE: frame = patch(frame, 0, 8'h05, 8'h0F);
        STORM_LENGTH: begin
          frame = patch(frame, 2, 8'((length + 40) >> 8), 8'hFF);
          frame = patch(frame, 3, 8'(length + 40), 8'hFF);
        end
        STORM_DOMAIN: frame = patch(frame, 4, 8'd77, 8'hFF);
        STORM_SDO: frame = patch(frame, 5, 8'h01, 8'hFF);
        STORM_RESERVED: frame = patch(frame, 19, 8'h01, 8'hFF);
        default: ;
      endcase
      return frame;
    endfunction

    task automatic send(atw_node node, atw_msg_t msg, output real depart, output bit good);
      atw_storm_kind_e kind;
      atw_msg_t spoiled;
      atw_bytes_t frame;
      atw_rx_reason_e reason;
      real extra;
      real ignored;

      good = 1;
      extra = 0.0;
      sender = node;

      // Drop the Follow_Up and restart the Sync count, so the next Sync repeats its sequenceId
      if (msg.msg_type == `ATW_MSG_FOLLOW_UP && restart_armed && msg.seq == restart_seq) begin
        restart_armed = 0;
        restart_origins.push_back(atw_wts_to_fine(msg.origin));
      end else if (msg.msg_type == `ATW_MSG_FOLLOW_UP && restarts > 0) begin
        atw_gm source;
        restarts--;
        if ($cast(source, node)) begin
          source.sync_seq = msg.seq - 16'd1;
          restart_armed = 1;
          restart_seq = msg.seq;
        end
        depart = now_ns();
        good = 0;
        return;
      end
      kind = is_timing(msg.msg_type) ? pick(msg.msg_type) : STORM_NONE;
      if (is_timing(msg.msg_type)) timing_frames++;
      if (msg.msg_type == `ATW_MSG_PDELAY_REQ) requests++;
      kinds[kind]++;
      if (!by_type.exists(msg.msg_type)) by_type[msg.msg_type] = 0;
      if (kind != STORM_NONE) by_type[msg.msg_type]++;

      // Late arrivals of good frames
      if (kind == STORM_NONE && msg.msg_type == `ATW_MSG_SYNC && $urandom_range(99) < sync_delay_pct) begin
        extra = urand() * sync_delay_max_ns;
        delayed_syncs++;
      end
      if (kind == STORM_NONE && msg.msg_type == `ATW_MSG_PDELAY_RESP &&
          $urandom_range(99) < resp_delay_pct) begin
        extra = resp_delay_min_ns + urand() * (resp_delay_max_ns - resp_delay_min_ns);
        delayed_resps++;
      end

      // Good frame, late frame, rogue Announce, or the first copy of a duplicate
      if (kind == STORM_NONE || kind == STORM_DUPLICATE || kind == STORM_ROGUE) begin
        if (kind == STORM_ROGUE) begin
          msg.steps = 16'd255;
          rogue_announces++;
        end
        node.send_raw(node.frame_of(msg), 0, extra, depart);
        if (kind != STORM_DUPLICATE) return;

        // Send the second copy with the poison, so only a discarded copy is harmless
        case (msg.msg_type)
          `ATW_MSG_SYNC: duplicate_syncs++;
          `ATW_MSG_FOLLOW_UP: duplicate_follow_ups++;
          `ATW_MSG_PDELAY_REQ: duplicate_requests++;
          default: ;
        endcase
        spoiled = msg;
        spoiled.corr = msg.corr + STORM_POISON;
        #(duplicate_gap_ns * 1ns);
        node.send_raw(node.frame_of(spoiled), 0, 0.0, ignored);
        return;
      end

      // A spoiled frame carries the poison. A malformed response to an initiator
      // also names another requester, so the peer delay model of the testbench
      // never takes it, because that model checks only the FCS and the length.
      spoiled = msg;
      spoiled.corr = msg.corr + STORM_POISON;
      if (to_initiator && (msg.msg_type == `ATW_MSG_PDELAY_RESP || msg.msg_type == `ATW_MSG_PDELAY_RFU) &&
          kind != STORM_FCS && kind != STORM_TRUNCATE && kind != STORM_LENGTH) begin
        spoiled.req_id = msg.req_id ^ 80'h1;
      end
      frame = spoil(node, spoiled, kind);
      reason = atw_rx_check(frame, 0, rx_cfg);
      if (reason == ATW_RX_OK || reason == ATW_RX_NOT_PTP) begin
        errors++;
        $display("ERROR %s: %s frame of type %0h passes the ingress checks", name, kind.name(),
                 msg.msg_type);
      end
      if (!reasons.exists(reason)) reasons[reason] = 0;
      reasons[reason]++;
      node.bad_sent++;
      good = 0;
      node.send_raw(frame, 1, 0.0, depart);
    endtask

    function void report();
      string text;
      text = "";
      for (int k = 1; k < STORM_KINDS; k++) begin
        atw_storm_kind_e kind;
        kind = atw_storm_kind_e'(k);
        text = {text, $sformatf(" %s %0d", kind.name(), kinds[k])};
      end
      $display("storm %s: %0d timing frames, spoiled:%s; delayed Syncs %0d, delayed Pdelay_Resp %0d",
               name, timing_frames, text, delayed_syncs, delayed_resps);
      $display("storm %s: %0d Pdelay_Req sent, %0d of them spoiled (%0d as a duplicate)%s", name, requests,
               by_type.exists(`ATW_MSG_PDELAY_REQ) ? by_type[`ATW_MSG_PDELAY_REQ] : 0, duplicate_requests,
               (sender == null) ? "" : $sformatf("; responder checks of the model %0d", sender.pd_checked));
    endfunction
  endclass

  // Grandmaster and link partner whose frames go through a storm when one is set
  class atw_storm_gm extends atw_gm;
    atw_storm storm;

    // Initiate peer delay, because the grandmaster is the only requester on
    // the port 0 link of the first instance
    function new(string node_name, logic [63:0] id);
      super.new(node_name, id);
      storm = null;
      initiate_pdelay = 1;
    endfunction

    virtual task automatic send(atw_msg_t msg, output real depart, output bit good);
      if (storm == null || !storm.active) super.send(msg, depart, good);
      else storm.send(this, msg, depart, good);
    endtask
  endclass

  class atw_storm_partner extends atw_partner;
    atw_storm storm;

    function new(string node_name, logic [63:0] id);
      super.new(node_name, id);
      storm = null;
    endfunction

    virtual task automatic send(atw_msg_t msg, output real depart, output bit good);
      if (storm == null || !storm.active) super.send(msg, depart, good);
      else storm.send(this, msg, depart, good);
    endtask
  endclass

  // Grandmaster of one more domain on a shared wire; it only sends, because
  // the first grandmaster answers the peer delay requests of the link
  class atw_domain_gm extends atw_gm;
    function new(string node_name, logic [63:0] id);
      super.new(node_name, id);
    endfunction

    virtual task automatic run();
      fork
        run_sync();
        run_announce();
      join_none
    endtask
  endclass

endpackage
