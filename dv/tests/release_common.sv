// Helpers of the release-form tests

// Wait for the next falling edge of instance 0, after its tick has run, so
// that a change made now is driven by the following tick
task automatic rel_after_tick(int n = 1);
  wait_cycles(0, n);
  #1;
endtask

// Put a whole frame on the PHY RX stream of port p of instance 0, arriving
// now, so that the adapter starts it in its next tick when the port is idle
function automatic void rel_push_rx(int p, atw_bytes_t frame);
  atw_wire_frame f;
  f = new();
  f.data = frame;
  f.done = 1;
  f.id = -1;
  f.depart_ns = now_ns();
  f.arrive_ns = now_ns() - fine_to_ns(atw_ivl_to_fine(inst[0].rx_lat[p]));
  inst[0].rx_wire[p].stream.push_front(f);
endfunction

// Frame of a message from an identity of the test's own
function automatic atw_bytes_t rel_frame(atw_msg_t msg);
  return inst[0].frame_from(msg, 48'h02_00_00_5E_00_01);
endfunction

// Wait for the next frame of messageType on PHY RX of port p of instance 0
// (recorded with keep_records) and give its eof cycle and message
task automatic rel_wait_rx(int p, int msg_type, longint limit_cycles, output longint eof_cycle,
                           output atw_msg_t msg, output bit found);
  int seen;
  longint start;
  seen = inst[0].rx_records[p].size();
  start = inst[0].cycle;
  found = 0;
  while (!found && inst[0].cycle - start < limit_cycles) begin
    rel_after_tick();
    while (seen < inst[0].rx_records[p].size()) begin
      atw_phy_record r;
      r = inst[0].rx_records[p][seen];
      seen++;
      if (!r.err && inst[0].frame_type(r.data) == msg_type) begin
        found = 1;
        eof_cycle = r.eof_cycle;
        msg = inst[0].frame_msg(r.data);
      end
    end
  end
endtask

// Keep the frame records of instance 0 short
function automatic void rel_trim_records(int keep);
  for (int p = 0; p < NP; p++) begin
    while (inst[0].rx_records[p].size() > keep) void'(inst[0].rx_records[p].pop_front());
    while (inst[0].tx_records[p].size() > keep) void'(inst[0].tx_records[p].pop_front());
  end
endfunction
