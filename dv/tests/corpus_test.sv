// Ingress frame corpus test

localparam int CORPUS_SETTLE_CYCLES = 64;

// Read RX_FRAMES to RX_ERR_RESERVED of one port
task automatic corpus_read_counters(int port, output logic [31:0] values[ATW_RX_COUNTERS]);
  for (int c = 0; c < ATW_RX_COUNTERS; c++) apb_read(0, PORT_RX(port, 4 * c), values[c]);
endtask

// Put one frame on the wire into the port, with err on its last beat if asked
task automatic corpus_send(atw_wire line, atw_bytes_t frame, bit err);
  atw_wire_frame f;
  wait_until_ns(line.free_ns - line.delay_ns);
  f = new();
  f.data = frame;
  f.err = err;
  f.depart_ns = now_ns();
  line.start(f);
  line.finish(f);
endtask

// Count one corpus error, and end a mutant run at the first one
function automatic void corpus_error(string text);
  failures++;
  $display("ERROR: %s", text);
  stop_on_error(text);
endfunction

task automatic test_corpus();
  atw_corpus_entry_t entries[$];
  atw_rx_cfg_t cfg;
  atw_rx_reason_e model_reason;
  atw_wire line;
  atw_link port_link;
  logic [31:0] counts_before[ATW_RX_COUNTERS];
  logic [31:0] counts_after[ATW_RX_COUNTERS];
  int deltas[ATW_RX_COUNTERS];
  int totals[ATW_RX_COUNTERS];
  int reasons[atw_rx_reason_e];
  logic [31:0] error_sum;
  string path;
  int port;
  int count;
  int samples_before;
  int samples_after_bad;

  // Load the corpus
  start_watchdog(4_000_000);
  path = "dv/tests/cases/corpus.hex";
  void'($value$plusargs("CORPUS=%s", path));
  path = atw_find_file(path);
  port = 0;
  void'($value$plusargs("CORPUS_PORT=%d", port));
  if (port != 0 && port != 1) fail("+CORPUS_PORT must be 0 or 1");
  count = atw_corpus_read(path, entries, cfg);
  $display("corpus: %0d frames from %s into port %0d", count, path, port);
  if (count <= 0) fail($sformatf("corpus %s not readable", path));
  foreach (totals[c]) totals[c] = 0;
  samples_after_bad = 0;

  // One instance with quiet neighbours
  build_line(1, 100.0);
  gm.enabled = 0;
  port_link = (port == 0) ? link[0] : link[1];
  line = (port == 0) ? port_link.down : port_link.up;
  power_up(1);
  configure(0);

  // Load the domain table of the corpus
  for (int d = 0; d < ND; d++) begin
    apb_write(0, DOM_CFG(d), dom_cfg_value(cfg.enable[d], cfg.domain_num[d], cfg.major_sdo[d],
                                           cfg.minor_sdo[d]));
  end
  for (int d = ND; d < `ATW_MAX_DOMAINS; d++) cfg.enable[d] = 0;
  cfg.num_domains = ND;
  wait_cycles(0, 100);

  // Play each frame and compare the counter deltas
  foreach (entries[i]) begin
    model_reason = atw_rx_check(entries[i].frame, entries[i].err, cfg);
    if (model_reason != entries[i].reason) begin
      corpus_error($sformatf("corpus %s labelled %s, reference model says %s", entries[i].name,
                             atw_rx_reason_name(entries[i].reason), atw_rx_reason_name(model_reason)));
    end
    atw_rx_deltas(entries[i].reason, deltas);
    corpus_read_counters(port, counts_before);
    samples_before = atw_smp_pkg::count(0);
    corpus_send(line, entries[i].frame, entries[i].err);
    wait_ns(line.delay_ns + real'(entries[i].frame.size() + 20) * line.byte_ns());
    wait_cycles(0, CORPUS_SETTLE_CYCLES);
    corpus_read_counters(port, counts_after);
    for (int c = 0; c < ATW_RX_COUNTERS; c++) begin
      if (counts_after[c] - counts_before[c] != deltas[c]) begin
        corpus_error($sformatf("corpus %s (%s): %s went %0d -> %0d, expected +%0d", entries[i].name,
                               atw_rx_reason_name(entries[i].reason), atw_rx_counter_name(c),
                               counts_before[c], counts_after[c], deltas[c]));
      end
      totals[c] += deltas[c];
    end
    // No servo sample may follow a frame that fails a check
    if (entries[i].reason != ATW_RX_OK && atw_smp_pkg::count(0) != samples_before) begin
      samples_after_bad++;
      corpus_error($sformatf("corpus %s (%s): the servo took a sample after it", entries[i].name,
                             atw_rx_reason_name(entries[i].reason)));
    end
    reasons[entries[i].reason]++;
    $display("corpus: %0d/%0d %s (%s)", i + 1, count, entries[i].name,
             atw_rx_reason_name(entries[i].reason));
  end

  // Replay the whole corpus back to back at line rate, at both speeds
  for (int speed = 1; speed >= 0; speed--) begin
    $display("corpus: back-to-back replay of %0d frames at %s", count,
             speed ? "1 Gb/s" : "100 Mb/s");
    inst[0].speed_1g[port] = speed[0];
    port_link.set_speed(speed[0]);
    wait_cycles(0, 100);
    corpus_read_counters(port, counts_before);
    foreach (entries[i]) corpus_send(line, entries[i].frame, entries[i].err);
    wait_ns(line.delay_ns + real'(entries[count-1].frame.size() + 20) * line.byte_ns());
    wait_cycles(0, CORPUS_SETTLE_CYCLES);
    corpus_read_counters(port, counts_after);
    for (int c = 0; c < ATW_RX_COUNTERS; c++) begin
      if (counts_after[c] - counts_before[c] != totals[c]) begin
        corpus_error($sformatf("corpus replay at %s: %s moved by %0d, expected %0d",
                               speed ? "1 Gb/s" : "100 Mb/s", atw_rx_counter_name(c),
                               counts_after[c] - counts_before[c], totals[c]));
      end
    end
  end

  // RX_PTP is RX_GOOD plus the eight error counters
  error_sum = counts_after[2];
  for (int c = 3; c < ATW_RX_COUNTERS; c++) error_sum += counts_after[c];
  if (error_sum != counts_after[1]) begin
    corpus_error($sformatf("corpus: RX_PTP %0d, RX_GOOD plus errors %0d", counts_after[1], error_sum));
  end

  // Report
  $display("corpus: %0d servo samples taken, %0d after a bad frame", atw_smp_pkg::count(0),
           samples_after_bad);
  foreach (reasons[r]) $display("corpus: %-10s %0d frames", atw_rx_reason_name(r), reasons[r]);
  finish(1);
endtask
