// Held frames on the storm models

`timescale 1ps / 1fs
`include "atw_defs.vh"

package atw_storm_hold_pkg;
  import atw_ref_pkg::*;
  import atw_model_pkg::*;
  import atw_storm_pkg::*;

  typedef struct {
    real planned_ns;
    real depart_ns;
    string node;
    logic [3:0] msg_type;
    logic [15:0] seq;
    atw_storm_kind_e kind;
    real hold_ns;
  } atw_storm_event_t;

  localparam int STORM_EVENTS_KEPT = 4096;

  function automatic string atw_msg_type_name(logic [3:0] msg_type);
    case (msg_type)
      `ATW_MSG_SYNC: return "Sync";
      `ATW_MSG_FOLLOW_UP: return "Follow_Up";
      `ATW_MSG_PDELAY_REQ: return "Pdelay_Req";
      `ATW_MSG_PDELAY_RESP: return "Pdelay_Resp";
      `ATW_MSG_PDELAY_RFU: return "Pdelay_Resp_Follow_Up";
      `ATW_MSG_ANNOUNCE: return "Announce";
      default: return $sformatf("type %0h", msg_type);
    endcase
  endfunction

  // Holds of one storm node and the log of what its storm did to each frame
  class atw_storm_hold;
    string name;
    int sync_pct;
    real sync_max_ns;
    int resp_pct;
    real resp_min_ns;
    real resp_max_ns;
    int held_syncs;
    int held_resps;
    real longest_sync_ns;
    real longest_resp_ns;
    atw_storm_event_t events[$];

    function new(string node_name);
      name = node_name;
      sync_pct = 0;
      sync_max_ns = 0.0;
      resp_pct = 0;
      resp_min_ns = 0.0;
      resp_max_ns = 0.0;
      held_syncs = 0;
      held_resps = 0;
      longest_sync_ns = 0.0;
      longest_resp_ns = 0.0;
    endfunction

    // Hold frames at the sender instead of on the wire. A late arrival on the
    // wire keeps the planned departure in the Follow_Up or Pdelay_Resp_Follow_Up,
    // which no real sender does, so the storm's own late arrivals are turned off.
    function void take_over(atw_storm storm);
      sync_pct = storm.sync_delay_pct;
      sync_max_ns = storm.sync_delay_max_ns;
      resp_pct = storm.resp_delay_pct;
      resp_min_ns = storm.resp_delay_min_ns;
      resp_max_ns = storm.resp_delay_max_ns;
      storm.sync_delay_pct = 0;
      storm.resp_delay_pct = 0;
    endfunction

    // Only a two-step message is held, because a one-step sender has already
    // written its departure time into the frame
    task automatic hold(atw_storm storm, atw_msg_t msg, output real held_ns);
      held_ns = 0.0;
      if (storm == null || !storm.active || !msg.flags[`ATW_FLAG_TWO_STEP]) return;
      if (msg.msg_type == `ATW_MSG_SYNC && $urandom_range(99) < sync_pct) begin
        held_ns = urand() * sync_max_ns;
        held_syncs++;
        if (held_ns > longest_sync_ns) longest_sync_ns = held_ns;
      end
      if (msg.msg_type == `ATW_MSG_PDELAY_RESP && $urandom_range(99) < resp_pct) begin
        held_ns = resp_min_ns + urand() * (resp_max_ns - resp_min_ns);
        held_resps++;
        if (held_ns > longest_resp_ns) longest_resp_ns = held_ns;
      end
      if (held_ns > 0.0) #(held_ns * 1ns);
    endtask

    // Log a held or spoiled frame. The kind is the tally that moved during the
    // send, so a frame of another thread in the same step can be named instead.
    function void note(atw_storm storm, atw_msg_t msg, int kinds_before[STORM_KINDS], real planned_ns,
                       real held_ns, real depart_ns);
      atw_storm_event_t entry;
      if (storm == null) return;
      entry.kind = STORM_NONE;
      for (int k = 1; k < STORM_KINDS; k++) begin
        if (storm.kinds[k] != kinds_before[k]) entry.kind = atw_storm_kind_e'(k);
      end
      if (entry.kind == STORM_NONE && held_ns == 0.0) return;
      entry.planned_ns = planned_ns;
      entry.depart_ns = depart_ns;
      entry.node = name;
      entry.msg_type = msg.msg_type;
      entry.seq = msg.seq;
      entry.hold_ns = held_ns;
      events.push_back(entry);
      if (events.size() > STORM_EVENTS_KEPT) void'(events.pop_front());
    endfunction

    function void report();
      $display("storm %s: held %0d Syncs (longest %0.0f ns) and %0d Pdelay_Resp (longest %0.0f ns) before departure",
               name, held_syncs, longest_sync_ns, held_resps, longest_resp_ns);
    endfunction
  endclass

  class atw_storm_hold_gm extends atw_storm_gm;
    atw_storm_hold held;

    function new(string node_name, logic [63:0] id);
      super.new(node_name, id);
      held = new(node_name);
    endfunction

    virtual task automatic send(atw_msg_t msg, output real depart, output bit good);
      int kinds_before[STORM_KINDS];
      real planned_ns;
      real held_ns;
      planned_ns = now_ns();
      held.hold(storm, msg, held_ns);
      if (storm != null) kinds_before = storm.kinds;
      super.send(msg, depart, good);
      if (storm != null && storm.active) held.note(storm, msg, kinds_before, planned_ns, held_ns, depart);
    endtask
  endclass

  class atw_storm_hold_partner extends atw_storm_partner;
    atw_storm_hold held;

    function new(string node_name, logic [63:0] id);
      super.new(node_name, id);
      held = new(node_name);
    endfunction

    virtual task automatic send(atw_msg_t msg, output real depart, output bit good);
      int kinds_before[STORM_KINDS];
      real planned_ns;
      real held_ns;
      planned_ns = now_ns();
      held.hold(storm, msg, held_ns);
      if (storm != null) kinds_before = storm.kinds;
      super.send(msg, depart, good);
      if (storm != null && storm.active) held.note(storm, msg, kinds_before, planned_ns, held_ns, depart);
    endtask
  endclass

endpackage
