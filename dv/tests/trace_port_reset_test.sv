// Port reset inside a received Announce with a pathTrace

// Size of an Announce with a 12-entry pathTrace
localparam int TRP_FRAME_BYTES = 182;
localparam int TRP_ENTRIES = 12;

// Cycles from the start of an APB write in a test task to its return
localparam int TRP_WRITE_CYCLES = 8;

// Traces of the relayed Announces seen on port 1, and the cut trace that must never appear
logic [63:0] trp_seen[$][$];
logic [63:0] trp_cut[$];
int trp_cut_relayed;

// Record the pathTrace of every Announce leaving port 1
task automatic trp_monitor();
  atw_bytes_t frame;
  longint cycle;
  int phase;
  real edge_ns;
  real depart_ns;
  atw_fine_t tod[ND];
  atw_parsed_t parsed;
  bit err;
  forever begin
    logic [63:0] trace[$];
    bit cut;
    review_next_tx(1, frame, cycle, phase, edge_ns, depart_ns, tod, err);
    if (err || !atw_fcs_ok(frame)) continue;
    parsed = atw_parse(frame);
    if (!parsed.is_ptp || parsed.msg.msg_type != `ATW_MSG_ANNOUNCE) continue;
    if (parsed.msg.trace_tlv) begin
      for (int k = 0; k < parsed.msg.trace_len; k++) trace.push_back(parsed.msg.trace[k]);
    end
    trp_seen.push_back(trace);

    // Check that no entry of the cut trace past the grandmaster's reaches the relay
    cut = 0;
    foreach (trace[k]) foreach (trp_cut[j]) if (j > 0 && trace[k] == trp_cut[j]) cut = 1;
    if (cut) begin
      trp_cut_relayed++;
      inst[0].error($sformatf("port 1 relayed an Announce at cycle %0d whose pathTrace holds entries of the Announce cut by the port reset",
                              cycle));
    end
  end
endtask

// Poll until ports 0 and 1 are asCapable and domain 0 receives Syncs again
task automatic trp_wait_ready(string when);
  logic [31:0] status[2];
  logic [31:0] slave;
  longint start;
  start = inst[0].cycle;
  forever begin
    apb_read(0, PD_STATUS(0), status[0]);
    apb_read(0, PD_STATUS(1), status[1]);
    apb_read(0, SYNC_SLAVE_PORT(0), slave);
    if (status[0][0] && status[1][0] && !slave[9]) break;
    if (inst[0].cycle - start > 600_000) begin
      inst[0].error($sformatf("%s: PD_STATUS %h %h, SLAVE_PORT %h after %0d cycles", when, status[0], status[1],
                              slave, inst[0].cycle - start));
      break;
    end
    wait_cycles(0, 2000);
  end
  $display("trace_port_reset: %s, ready after %0d cycles", when, inst[0].cycle - start);
endtask

// The pathTrace of an Announce of case c and kind, the grandmaster first
function automatic void trp_trace(int c, int kind, output logic [63:0] trace[$]);
  trace.delete();
  trace.push_back(gm.clock_id);
  for (int k = 1; k < TRP_ENTRIES; k++) trace.push_back({24'h02_00_5E, 8'(kind), 16'(c), 16'(k)});
endfunction

// Send an Announce and wait for a relayed Announce on port 1 with its trace and this instance's identity
task automatic trp_relayed(string when, logic [63:0] trace[$]);
  logic [63:0] expected[$];
  atw_bytes_t frame;
  real depart;
  int seen;
  bit found;
  longint start;
  expected = trace;
  expected.push_back(inst[0].clock_id);
  frame = announce_trace_frame(trace);
  if (frame.size() != TRP_FRAME_BYTES) begin
    inst[0].error($sformatf("%s: Announce of %0d bytes, expected %0d", when, frame.size(), TRP_FRAME_BYTES));
  end
  seen = trp_seen.size();
  gm.send_raw(frame, 0, 0.0, depart);
  start = inst[0].cycle;
  found = 0;
  while (!found && inst[0].cycle - start < 120_000) begin
    wait_cycles(0, 500);
    while (seen < trp_seen.size()) begin
      bit same;
      same = trp_seen[seen].size() == expected.size();
      foreach (expected[k]) if (same && trp_seen[seen][k] != expected[k]) same = 0;
      if (same) found = 1;
      seen++;
    end
  end
  $display("trace_port_reset: %s, relayed with its pathTrace of %0d entries: %s", when, expected.size(),
           found ? "yes" : "no");
  if (!found) begin
    string last;
    last = "none";
    if (trp_seen.size() > 0) begin
      last = "";
      for (int k = 0; k < trp_seen[$].size(); k++) last = {last, $sformatf(" %h", trp_seen[$][k])};
    end
    inst[0].error($sformatf("%s: no Announce relayed on port 1 within %0d cycles with the %0d-entry pathTrace ending %h, last seen:%s",
                            when, 120_000, expected.size(), expected[$], last));
  end
endtask

// Send the Announce to be cut and set PORT_RESET[0] set_at cycles after its
// sof, clearing it clear_after cycles later
task automatic trp_cut_case(int c, int set_at, int clear_after);
  logic [63:0] trace[$];
  atw_bytes_t frame;
  real depart;
  longint sof;
  longint set_done;
  longint clear_done;
  longint eof_due;
  trp_trace(c, 8'hC7, trace);
  trp_cut = trace;
  frame = announce_trace_frame(trace);
  gm.send_raw(frame, 0, 0.0, depart);

  // Find its sof on PHY RX of port 0
  sof = -1;
  while (sof < 0) begin
    rel_after_tick();
    if (inst[0].vif.phy_rx_valid[0] === 1'b1 && inst[0].vif.phy_rx_sof[0] === 1'b1 &&
        inst[0].rx_frame[0] != null && inst[0].rx_frame[0].data.size() == TRP_FRAME_BYTES &&
        inst[0].frame_type(inst[0].rx_frame[0].data) == `ATW_MSG_ANNOUNCE) begin
      sof = inst[0].cycle;
    end
  end
  eof_due = sof + longint'($ceil(real'(TRP_FRAME_BYTES / 2 - 1) * 160.0 / 12.5));

  // Start each write so that it returns at the aimed cycle
  while (inst[0].cycle < sof + set_at - TRP_WRITE_CYCLES) rel_after_tick();
  inst[0].port_reset[0] = 1;
  apb_write(0, PORT_RESET, 32'h1);
  set_done = inst[0].cycle;
  while (inst[0].cycle < set_done + clear_after - TRP_WRITE_CYCLES) rel_after_tick();
  apb_write(0, PORT_RESET, 32'h0);
  inst[0].port_reset[0] = 0;
  clear_done = inst[0].cycle;
  $display("trace_port_reset: case %0d, Announce sof at cycle %0d, PORT_RESET[0] set by cycle %0d (+%0d), cleared by cycle %0d (+%0d), eof due at cycle %0d",
           c, sof, set_done, set_done - sof, clear_done, clear_done - set_done, eof_due);
  if (clear_done >= eof_due) inst[0].error($sformatf("case %0d: the reset ended after the eof", c));

  // Let the frame end and the port recover
  while (inst[0].cycle < eof_due + 200) rel_after_tick();
  $display("trace_port_reset: case %0d, frame ended without an assertion", c);
endtask

task automatic test_trace_port_reset();
  int set_at[6] = '{169, 169, 250, 500, 800, 1000};
  int clear_after[6] = '{20, 80, 50, 20, 80, 50};
  start_watchdog(6_000_000);
  hops = 1;
  build_line(1, 100.0);

  // Port 0 at 100 Mb/s, and every Announce from the test
  inst[0].speed_1g[0] = 0;
  link[0].set_speed(0);
  gm.announce_interval_ns = 1.0e12;
  trp_cut_relayed = 0;
  power_up(1);
  configure(0);
  apb_write(0, PD_TIMEOUT, 5000);
  apb_write(0, PD_INTERVAL, 10000);
  apb_write(0, ANN_INTERVAL(0), 20000);
  apb_write(0, ANN_RECEIPT_TIMEOUT(0), 4_000_000);
  gm.run();
  partner.run();
  fork
    trp_monitor();
  join_none

  foreach (set_at[c]) begin
    logic [63:0] trace[$];
    trp_wait_ready($sformatf("case %0d, before", c));
    trp_trace(c, 8'hA1, trace);
    trp_relayed($sformatf("case %0d, Announce before the cut", c), trace);
    trp_cut_case(c, set_at[c], clear_after[c]);
    trp_wait_ready($sformatf("case %0d, after the port reset", c));
    trp_trace(c, 8'hB2, trace);
    trp_relayed($sformatf("case %0d, next Announce", c), trace);
  end
  $display("trace_port_reset: %0d cases, %0d relayed Announces seen, %0d with the cut trace", $size(set_at),
           trp_seen.size(), trp_cut_relayed);
  finish(1);
endtask
