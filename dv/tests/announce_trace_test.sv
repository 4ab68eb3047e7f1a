// Good Announce followed by two bad ones

int announce_trace_round;
real announce_trace_from_ns;
logic [63:0] announce_trace_expected[$];
int announce_trace_matched[8];
int announce_trace_wrong;

// Compare the pathTrace of every Announce leaving port 1 with the last good one
task automatic announce_trace_monitor();
  atw_bytes_t frame;
  longint cycle;
  int phase;
  real edge_ns;
  real depart_ns;
  atw_fine_t tod[ND];
  atw_parsed_t parsed;
  bit err;
  forever begin
    review_next_tx(1, frame, cycle, phase, edge_ns, depart_ns, tod, err);
    if (err || !atw_fcs_ok(frame)) continue;
    parsed = atw_parse(frame);
    if (!parsed.is_ptp || parsed.msg.msg_type != `ATW_MSG_ANNOUNCE) continue;
    if (announce_trace_round < 0 || depart_ns < announce_trace_from_ns) continue;
    begin
      bit same;
      string seen;
      same = parsed.msg.trace_tlv && parsed.msg.trace_len == announce_trace_expected.size();
      for (int k = 0; k < parsed.msg.trace_len && same; k++) begin
        if (parsed.msg.trace[k] != announce_trace_expected[k]) same = 0;
      end
      if (same) begin
        announce_trace_matched[announce_trace_round]++;
      end else begin
        seen = "";
        for (int k = 0; k < parsed.msg.trace_len; k++) seen = {seen, $sformatf(" %h", parsed.msg.trace[k])};
        announce_trace_wrong++;
        $display("ERROR: round %0d relayed pathTrace (%0d entries):%s, expected %0d entries ending %h",
                 announce_trace_round, parsed.msg.trace_len, seen, announce_trace_expected.size(),
                 announce_trace_expected[$]);
      end
    end
  end
endtask

// Announce of the grandmaster model with a pathTrace
function automatic atw_bytes_t announce_trace_frame(logic [63:0] trace[$]);
  atw_msg_t msg;
  gm.announce_seq++;
  msg = gm.new_msg(`ATW_MSG_ANNOUNCE);
  msg.seq = gm.announce_seq;
  msg.log_int = gm.log_announce;
  msg.flags[3] = 1'b1;
  msg.utc_offset = 16'd37;
  msg.prio1 = gm.prio1;
  msg.quality = gm.quality;
  msg.prio2 = gm.prio2;
  msg.gm_id = gm.clock_id;
  msg.steps = 0;
  msg.time_source = 8'h20;
  msg.trace_len = trace.size();
  foreach (trace[k]) msg.trace[k] = trace[k];
  return gm.frame_of(msg);
endfunction

task automatic test_announce_trace();
  localparam int ROUNDS = 5;
  atw_rx_cfg_t cfg;
  logic [31:0] counts_before[ATW_RX_COUNTERS];
  logic [31:0] counts_after[ATW_RX_COUNTERS];
  int deltas[ATW_RX_COUNTERS];
  int expected[ATW_RX_COUNTERS];
  logic [31:0] status;
  start_watchdog(5_000_000);
  hops = 1;
  build_line(1, 100.0);

  // Keep the Syncs so PTSF-lossSync stays low, and send every later Announce from here
  gm.announce_interval_ns = 1.0e12;
  announce_trace_round = -1;
  announce_trace_wrong = 0;
  foreach (announce_trace_matched[k]) announce_trace_matched[k] = 0;
  cfg = atw_rx_cfg_default();
  cfg.enable[0] = 1;
  cfg.num_domains = ND;
  power_up(1);
  configure(0);
  apb_write(0, PD_TIMEOUT, 10000);
  apb_write(0, PD_INTERVAL, 20000);
  gm.run();
  partner.run();
  fork
    announce_trace_monitor();
  join_none

  // Wait until both ports are asCapable
  wait_ns(2.0e6);
  for (int p = 0; p < 2; p++) begin
    apb_read(0, PD_STATUS(p), status);
    if (!status[0]) inst[0].error($sformatf("port %0d not asCapable", p));
  end

  for (int round = 0; round < ROUNDS; round++) begin
    logic [63:0] good[$];
    logic [63:0] other[$];
    atw_bytes_t frames[3];
    atw_bytes_t bad;
    real depart;

    // Build a good trace of 2 + round entries and bad ones with other entries
    good.push_back(gm.clock_id);
    for (int k = 0; k < 1 + round; k++) good.push_back({32'h00_1B_19_FF, 16'h1000 + 16'(round), 16'(k)});
    frames[0] = announce_trace_frame(good);
    other.push_back(gm.clock_id);
    for (int k = 0; k < 6; k++) other.push_back({32'hBA_D0_00_00, 16'(round), 16'(k)});
    bad = announce_trace_frame(other);
    bad[bad.size()-1] ^= 8'h5A;
    frames[1] = bad;
    frames[2] = gm.truncate(announce_trace_frame(other), 14 + 64 + 4 + 8 * (2 + round % 3));
    foreach (expected[c]) expected[c] = 0;
    for (int k = 1; k < 3; k++) begin
      atw_rx_deltas(atw_rx_check(frames[k], 0, cfg), deltas);
      foreach (expected[c]) expected[c] += deltas[c];
    end

    // Send the three back to back
    for (int c = 0; c < ATW_RX_COUNTERS; c++) apb_read(0, PORT_RX(0, 4 * c), counts_before[c]);
    announce_trace_expected = good;
    announce_trace_expected.push_back(inst[0].clock_id);
    announce_trace_round = round;
    announce_trace_from_ns = now_ns() + 50000.0;
    foreach (frames[k]) gm.send_raw(frames[k], k != 0, 0.0, depart);
    $display("announce_trace: round %0d, good pathTrace of %0d entries, then bad FCS and truncated",
             round, good.size());
    wait_ns(2.0 * ANNOUNCE_NS);

    // Check that the bad frames land in their own error counters
    for (int c = 0; c < ATW_RX_COUNTERS; c++) apb_read(0, PORT_RX(0, 4 * c), counts_after[c]);
    for (int c = 3; c < ATW_RX_COUNTERS; c++) begin
      if (counts_after[c] - counts_before[c] != expected[c]) begin
        inst[0].error($sformatf("round %0d: %s moved by %0d, expected %0d", round, atw_rx_counter_name(c),
                                counts_after[c] - counts_before[c], expected[c]));
      end
    end
    $display("announce_trace: round %0d, %0d relayed Announces with the good pathTrace", round,
             announce_trace_matched[round]);
    if (announce_trace_matched[round] == 0) inst[0].error($sformatf("round %0d: no relayed Announce with the good pathTrace", round));
  end
  if (announce_trace_wrong != 0) inst[0].error($sformatf("%0d relayed Announces with a wrong pathTrace", announce_trace_wrong));
  finish(1);
endtask
