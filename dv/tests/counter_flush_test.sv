// Statistics counters across core reset, clearing writes and increments (DR-25)

localparam int CFL_PROBE_PORT = 2;
localparam int CFL_SWEEP = 64;
localparam int CFL_SETTLE = 1000;

// What the testbench counts for a counter after a core reset
typedef enum int {
  CFL_ZERO,
  CFL_RX,
  CFL_PD_REQ,
  CFL_PD_RESP
} cfl_model_e;

typedef struct {
  logic [15:0] addr;
  string name;
  cfl_model_e model;
  int port;
  int index;
} cfl_counter_t;

cfl_counter_t cfl_counters[$];
atw_rx_cfg_t cfl_rx_cfg;
int cfl_reads_checked;
int cfl_sweep_probes;

// Every RC register of the map
function automatic void cfl_list();
  string rx_names[16] = '{"RX_FRAMES", "RX_PTP", "RX_GOOD", "RX_ERR_FCS", "RX_ERR_TRUNCATED", "RX_ERR_VERSION",
                          "RX_ERR_TYPE", "RX_ERR_LENGTH", "RX_ERR_DOMAIN", "RX_ERR_SDO", "RX_ERR_RESERVED",
                          "RX_DROP_PDELAY", "RX_DROP_SYNC", "RX_DROP_ANNOUNCE", "RX_TRACE_DROP", "RX_DROP_EPOCH"};
  string sync_names[10] = '{"RX_SYNC", "RX_FU", "DISCARD_STALE", "FU_NO_MATCH", "RECEIPT_TIMEOUT", "TX_SYNC",
                            "TX_FU", "REC_MISMATCH", "SAMPLES", "FU_TIMEOUT"};
  string bmca_names[8] = '{"RX_ANNOUNCE", "DISCARD_STEPS", "DISCARD_OWN", "DISCARD_LOOP", "ANN_TIMEOUT",
                           "TX_ANNOUNCE", "RX_SIGNALING", "TX_SIGNALING"};
  string pd_names[10] = '{"TX_REQ", "RX_RESP", "RX_RESP_FU", "LOST", "MULTI_RESP", "RX_REQ", "TX_RESP", "OUTLIER",
                          "REC_MISMATCH", "REQ_REPEAT"};
  string servo_names[4] = '{"SAMPLES", "STALE_DROP", "REJECTED", "STEPS"};
  string tx_names[5] = '{"RESP_DROP", "STALE_DROP", "HEADLESS_DROP", "MAC_FRAMES", "TRACE_UNDERRUN"};
  string tsu_names[3] = '{"PHASE_LATE", "REC_DROP", "SW_DROP"};
  string edit_names[3] = '{"EDITED", "CSUM_UPDATED", "EDIT_SKIPPED"};
  cfl_counters.delete();
  for (int d = 0; d < ND; d++) begin
    for (int k = 0; k < 10; k++) cfl_add(SYNC_REG(d, 'h10 + 4 * k), $sformatf("SYNC(%0d).%s", d, sync_names[k]), CFL_ZERO, 0, 0);
    for (int k = 0; k < 8; k++) cfl_add(BMCA_REG(d, 'h60 + 4 * k), $sformatf("BMCA(%0d).%s", d, bmca_names[k]), CFL_ZERO, 0, 0);
    for (int k = 0; k < 4; k++) cfl_add(SERVO_REG(d, 'h30 + 4 * k), $sformatf("SERVO(%0d).%s", d, servo_names[k]), CFL_ZERO, 0, 0);
    cfl_add(clk_dom(d, 'h1C), $sformatf("CLOCK(%0d).STEP_DROPPED", d), CFL_ZERO, 0, 0);
    cfl_add(MAX_TE_LO(d), $sformatf("MAX_TE_LO(%0d)", d), CFL_ZERO, 0, 0);
  end
  for (int p = 0; p < NP; p++) begin
    for (int k = 0; k < 10; k++) begin
      cfl_model_e model;
      model = CFL_ZERO;
      if (pd_names[k] == "RX_REQ") model = CFL_PD_REQ;
      if (pd_names[k] == "RX_RESP" || pd_names[k] == "RX_RESP_FU") model = CFL_PD_RESP;
      cfl_add(PD_PORT(p, 'h10 + 4 * k), $sformatf("PD(%0d).%s", p, pd_names[k]), model, p, k);
    end
    for (int k = 0; k < 16; k++) cfl_add(PORT_RX(p, 4 * k), $sformatf("PORT(%0d).%s", p, rx_names[k]), CFL_RX, p, k);
    for (int k = 0; k < 3; k++) cfl_add(PORT_TSU(p, 'h40 + 4 * k), $sformatf("PORT(%0d).%s", p, tsu_names[k]), CFL_ZERO, p, 0);
    for (int k = 0; k < 7; k++) cfl_add(PORT_TX(p, 'h20 + 4 * k), $sformatf("PORT(%0d).SENT(%0d)", p, k), CFL_ZERO, p, 0);
    for (int k = 0; k < 5; k++) cfl_add(PORT_TX(p, 'h40 + 4 * k), $sformatf("PORT(%0d).%s", p, tx_names[k]), CFL_ZERO, p, 0);
    for (int k = 0; k < 3; k++) cfl_add(PORT_EDIT(p, 'h10 + 4 * k), $sformatf("PORT(%0d).%s", p, edit_names[k]), CFL_ZERO, p, 0);
    cfl_add(IO('h114 + 'h20 * p), $sformatf("GATE_STARTS(%0d)", p), CFL_ZERO, 0, 0);
  end
  cfl_add(MON('h020), "MON_FAULTS", CFL_ZERO, 0, 0);
  cfl_add(MON('h024), "MON_COMPARES", CFL_ZERO, 0, 0);
  cfl_add(MON('h040), "PPS_EDGES", CFL_ZERO, 0, 0);
  cfl_add(MON('h044), "PPS_AVERAGES", CFL_ZERO, 0, 0);
  cfl_add(IO('h0A8), "EVENT_DROPS", CFL_ZERO, 0, 0);
  cfl_add(IO('h0AC), "REALIGNS", CFL_ZERO, 0, 0);
endfunction

function automatic void cfl_add(logic [15:0] addr, string name, cfl_model_e model, int port, int index);
  cfl_counter_t c;
  c.addr = addr;
  c.name = name;
  c.model = model;
  c.port = port;
  c.index = index;
  cfl_counters.push_back(c);
endfunction

// RX counter deltas of the frames of port p that start at or after cycle
// first_sof: lower counts frames that ended before cycle lower_end, upper
// every frame that ended by cycle upper_end. A frame that began before
// first_sof and ended after first_sof - 64 may count too: in RX_FRAMES alone
// when a reset cut it (cut set), in full otherwise.
function automatic void cfl_rx_bounds(int p, int counter, longint first_sof, longint lower_end, longint upper_end,
                                      atw_rx_cfg_t cfg, bit cut, output int lower, output int upper);
  int deltas[ATW_RX_COUNTERS];
  lower = 0;
  upper = 0;
  if (counter >= ATW_RX_COUNTERS) return;
  foreach (inst[0].rx_records[p][k]) begin
    atw_phy_record r;
    r = inst[0].rx_records[p][k];
    if (r.eof_cycle > upper_end) continue;
    atw_rx_deltas(inst[0].frame_reason(r.data, r.err, cfg), deltas);
    if (r.sof_cycle < first_sof) begin
      if (cut && counter == 0 && r.eof_cycle >= first_sof) upper++;
      if (!cut && r.eof_cycle >= first_sof - 64) upper += deltas[counter];
      continue;
    end
    upper += deltas[counter];
    if (r.eof_cycle < lower_end) lower += deltas[counter];
  end
endfunction

// Good Pdelay messages of one type on port p in the same windows
function automatic void cfl_pd_bounds(int p, int msg_type, longint first_sof, longint lower_end, longint upper_end,
                                      output int lower, output int upper);
  lower = 0;
  upper = 0;
  foreach (inst[0].rx_records[p][k]) begin
    atw_phy_record r;
    r = inst[0].rx_records[p][k];
    if (r.eof_cycle > upper_end || r.sof_cycle < first_sof || r.err) continue;
    if (inst[0].frame_reason(r.data, 0, atw_rx_cfg_default()) != ATW_RX_OK) continue;
    if (inst[0].frame_type(r.data) != msg_type) continue;
    upper++;
    if (r.eof_cycle < lower_end) lower++;
  end
endfunction

// Read every counter, the first in the first cycle after a one-cycle core
// reset, and compare each with the testbench's count since the reset
task automatic cfl_core_reset(int round);
  logic [31:0] values[$];
  longint queued[$];
  longint done[$];
  longint release_cycle;
  int first;
  int order[$];
  int bad;
  first = (round * cfl_counters.size()) / 3;
  for (int k = 0; k < cfl_counters.size(); k++) order.push_back((first + k) % cfl_counters.size());
  $display("counter_flush: core reset %0d in mid-traffic, %0d counters read from %s on", round,
           cfl_counters.size(), cfl_counters[first].name);

  // Hold rst_n low for two cycles, with every read queued for the first cycle after
  rel_after_tick();
  for (int p = 0; p < 2; p++) begin
    foreach (inst[0].mac_expect[p][k]) inst[0].mac_expect[p][k].may_cut = 1;
    if (inst[0].mac_active[p] != null) inst[0].mac_active[p].may_cut = 1;
    inst[0].mac_queue[p].delete();
  end
  inst[0].set_reset(0);
  rel_after_tick();
  inst[0].release_request = 1;
  fork
    begin
      foreach (order[k]) begin
        logic [31:0] value;
        queued.push_back(inst[0].cycle);
        apb_read(0, cfl_counters[order[k]].addr, value);
        values.push_back(value);
        done.push_back(inst[0].cycle);
      end
    end
  join_none
  rel_after_tick();
  release_cycle = inst[0].cycle;
  while (values.size() < order.size()) rel_after_tick();
  rel_after_tick(2);

  // Port resets end one cycle after the core reset
  bad = 0;
  foreach (order[k]) begin
    cfl_counter_t c;
    int lower;
    int upper;
    c = cfl_counters[order[k]];
    case (c.model)
      CFL_RX: cfl_rx_bounds(c.port, c.index, release_cycle + 1, queued[k] - 8, done[k], atw_rx_cfg_default(), 1, lower,
                             upper);
      CFL_PD_REQ: cfl_pd_bounds(c.port, `ATW_MSG_PDELAY_REQ, release_cycle + 1, queued[k] - NP * 27 - 30, done[k], lower, upper);
      CFL_PD_RESP: begin
        cfl_pd_bounds(c.port, (c.index == 1) ? `ATW_MSG_PDELAY_RESP : `ATW_MSG_PDELAY_RFU, release_cycle + 1,
                      queued[k], done[k], lower, upper);
        lower = 0;
      end
      default: begin
        lower = 0;
        upper = 0;
      end
    endcase
    cfl_reads_checked++;
    if (int'(values[k]) < lower || int'(values[k]) > upper || $isunknown(values[k])) begin
      bad++;
      inst[0].error($sformatf("%s reads %0d at cycle %0d after a core reset, the testbench counts %0d to %0d",
                              c.name, values[k], queued[k] - release_cycle, lower, upper));
    end
  end
  $display("counter_flush: core reset %0d, first read in cycle %0d after the release, %0d of %0d counters outside the count",
           round, queued[0] + 1 - release_cycle, bad, order.size());
  configure(0);
endtask

// Probe frames of port 2 and the counter each one steps by one
function automatic atw_bytes_t cfl_probe(int kind, logic [15:0] seq);
  atw_msg_t msg;
  case (kind)
    0: msg = atw_msg_default(`ATW_MSG_SYNC);
    1: msg = atw_msg_default(`ATW_MSG_PDELAY_REQ);
    default: begin
      msg = atw_msg_default(`ATW_MSG_ANNOUNCE);
      msg.trace_len = 1;
      msg.trace[0] = 64'h00_1B_19_FF_FE_00_0D_01;
      msg.gm_id = 64'h00_1B_19_FF_FE_00_0D_01;
      msg.prio1 = 8'd250;
    end
  endcase
  msg.src_id = {64'h00_1B_19_FF_FE_00_0D_01, 16'd1};
  msg.seq = seq;
  return rel_frame(msg);
endfunction

function automatic logic [15:0] cfl_probe_counter(int kind);
  case (kind)
    0: return SYNC_RX_SYNC(0);
    1: return PD_PORT(CFL_PROBE_PORT, 'h24);
    default: return BMCA_REG(0, 'h60);
  endcase
endfunction

function automatic int cfl_probe_type(int kind);
  case (kind)
    0: return `ATW_MSG_SYNC;
    1: return `ATW_MSG_PDELAY_REQ;
    default: return `ATW_MSG_ANNOUNCE;
  endcase
endfunction

// Send one probe and start an access offset cycles after its eof: a read,
// which must give the count before or after the probe, or a clearing write
task automatic cfl_probe_access(int kind, int offset, bit clear, logic [15:0] seq, output logic [31:0] value);
  longint eof_cycle;
  atw_msg_t msg;
  bit found;
  rel_push_rx(CFL_PROBE_PORT, cfl_probe(kind, seq));
  rel_wait_rx(CFL_PROBE_PORT, cfl_probe_type(kind), 400, eof_cycle, msg, found);
  if (!found) inst[0].error($sformatf("probe %0d did not reach port %0d", kind, CFL_PROBE_PORT));
  while (inst[0].cycle < eof_cycle + offset) rel_after_tick();
  if (clear) apb_write(0, cfl_probe_counter(kind), 32'd0);
  else apb_read(0, cfl_probe_counter(kind), value);
  cfl_sweep_probes++;
endtask

// Sweep the access over the cycles around the counter's increment and flush
task automatic cfl_sweep(int kind);
  logic [31:0] count;
  logic [31:0] value;
  int seen_before;
  int seen_after;
  int cleared_zero;
  int cleared_one;
  int first_after;
  int last_before;
  logic [15:0] seq;
  seq = 16'(1000 * (kind + 1));
  apb_write(0, cfl_probe_counter(kind), 32'd0);
  rel_after_tick(CFL_SETTLE);
  apb_read(0, cfl_probe_counter(kind), count);
  if (count != 0) inst[0].error($sformatf("probe counter %0d reads %0d after a clear with no probe", kind, count));

  // Reads: the count before or after the probe, and after it once the increment is surely in
  seen_before = 0;
  seen_after = 0;
  first_after = -1;
  last_before = -1;
  for (int offset = 0; offset <= CFL_SWEEP; offset++) begin
    int at;
    at = (offset == CFL_SWEEP) ? CFL_SETTLE : offset;
    seq++;
    cfl_probe_access(kind, at, 0, seq, value);
    if (value == count) begin
      seen_before++;
      last_before = at;
    end else if (value == count + 1) begin
      seen_after++;
      if (first_after < 0) first_after = at;
    end else begin
      inst[0].error($sformatf("probe counter %0d reads %0d %0d cycles after the probe's eof, the testbench counts %0d or %0d",
                              kind, value, at, count, count + 1));
    end
    if (at == CFL_SETTLE && value != count + 1) begin
      inst[0].error($sformatf("probe counter %0d reads %0d long after the probe, %0d expected", kind, value, count + 1));
    end
    count++;
    rel_after_tick(CFL_SETTLE);
  end
  apb_read(0, cfl_probe_counter(kind), value);
  if (value != count) inst[0].error($sformatf("probe counter %0d reads %0d after %0d probes", kind, value, count));

  // Clearing writes: the increment counts when it comes in the cycle of the clear or after it
  cleared_zero = 0;
  cleared_one = 0;
  for (int offset = 0; offset <= CFL_SWEEP; offset++) begin
    int at;
    at = (offset == CFL_SWEEP) ? CFL_SETTLE : offset;
    seq++;
    cfl_probe_access(kind, at, 1, seq, value);
    rel_after_tick(CFL_SETTLE);
    apb_read(0, cfl_probe_counter(kind), value);
    if (value == 0) cleared_zero++;
    else if (value == 1) cleared_one++;
    else inst[0].error($sformatf("probe counter %0d reads %0d after a clear %0d cycles after the probe's eof", kind, value, at));
    if (kind < 2 && at <= 2 && value != 1) inst[0].error($sformatf("probe counter %0d lost the increment of a probe cleared %0d cycles after its eof", kind, at));
    if (at == CFL_SETTLE && value != 0) inst[0].error($sformatf("probe counter %0d reads %0d after a clear long after the probe", kind, value));
  end
  $display("counter_flush: probe counter %0d (%0d probes), reads gave the count before %0d times (last at offset %0d) and after %0d times (first at offset %0d); clears left 1 %0d times and 0 %0d times",
           kind, 2 * (CFL_SWEEP + 1), seen_before, last_before, seen_after, first_after, cleared_one, cleared_zero);
  if (seen_before == 0 || seen_after < 2 || cleared_zero < 2 || cleared_one == 0) begin
    inst[0].error($sformatf("probe counter %0d: the sweep did not cross the increment", kind));
  end
endtask

// Bad frames of every kind on every port with a neighbour, each counted by reason
task automatic cfl_balance();
  atw_storm_pkg::atw_storm spoiler;
  logic [31:0] rx_first[3][ATW_RX_COUNTERS];
  logic [31:0] rx_last[3][ATW_RX_COUNTERS];
  longint first_sof[3];
  longint read_cycle;
  int sent[3];
  spoiler = new("balance");
  for (int p = 0; p < 3; p++) begin
    sent[p] = 0;
    robust_read_rx(0, p, rx_first[p]);
    first_sof[p] = inst[0].cycle;
  end
  for (int round = 0; round < 3; round++) begin
    for (int kind = int'(atw_storm_pkg::STORM_FCS); kind <= int'(atw_storm_pkg::STORM_RESERVED); kind++) begin
      for (int base = 0; base < 4; base++) begin
        atw_msg_t msg;
        atw_bytes_t frame;
        int p;
        p = 1 + (round + kind + base) % 2;
        case (base)
          0: msg = gm.new_msg(`ATW_MSG_SYNC);
          1: msg = gm.new_msg(`ATW_MSG_FOLLOW_UP);
          2: msg = gm.new_msg(`ATW_MSG_PDELAY_REQ);
          default: msg = gm.new_msg(`ATW_MSG_ANNOUNCE);
        endcase
        msg.seq = 16'(7000 + 100 * round + 10 * kind + base);
        frame = spoiler.spoil(gm, msg, atw_storm_pkg::atw_storm_kind_e'(kind));
        rel_push_rx(p, frame);
        sent[p]++;
        rel_after_tick(60 + $urandom_range(40));
      end
    end
  end
  rel_after_tick(2000);

  // Compare per port and per reason with the testbench's own count
  for (int p = 0; p < 3; p++) begin
    robust_read_rx(0, p, rx_last[p]);
    read_cycle = inst[0].cycle;
    for (int c = 0; c < ATW_RX_COUNTERS; c++) begin
      int lower;
      int upper;
      cfl_rx_bounds(p, c, first_sof[p], read_cycle - 16 * ATW_RX_COUNTERS, read_cycle, cfl_rx_cfg, 0, lower, upper);
      cfl_reads_checked++;
      if (int'(rx_last[p][c] - rx_first[p][c]) < lower || int'(rx_last[p][c] - rx_first[p][c]) > upper) begin
        inst[0].error($sformatf("port %0d %s moved by %0d over the bad frames, the testbench counts %0d to %0d", p,
                                atw_rx_counter_name(c), rx_last[p][c] - rx_first[p][c], lower, upper));
      end else begin
        $display("counter_flush: port %0d %-16s +%0d (testbench %0d to %0d)", p, atw_rx_counter_name(c),
                 rx_last[p][c] - rx_first[p][c], lower, upper);
      end
    end
  end
  $display("counter_flush: %0d and %0d bad frames injected on ports 1 and 2", sent[1], sent[2]);
endtask

task automatic test_counter_flush();
  atw_link probe_link;
  start_watchdog(1_500_000);
  hops = 1;
  cfl_reads_checked = 0;
  cfl_sweep_probes = 0;
  cfl_list();
  cfl_rx_cfg = atw_rx_cfg_default();
  cfl_rx_cfg.enable[0] = 1;
  cfl_rx_cfg.domain_num[0] = 0;
  build_line(1, 100.0);
  set_oscillator(inst[0].osc, 50.0, 0.0);
  inst[0].keep_records = 1;

  // The bad frames on port 1 hold the partner's frames back, which it sees
  // as a longer link
  partner.pd_tolerance_ns = 1000.0;

  // Port 2 takes the probes and sends its answers nowhere
  probe_link = new("probe");
  inst[0].rx_wire[CFL_PROBE_PORT] = probe_link.up;
  inst[0].link_up[CFL_PROBE_PORT] = 1;
  power_up(1);
  configure(0);
  gm.run();
  partner.run();

  // Core resets in mid-traffic, each after the counters have moved
  for (int round = 0; round < 3; round++) begin
    fork
      begin
        mac_traffic(0, 0, 6, 300);
        mac_traffic(0, 1, 6, 300);
      end
    join_none
    wait_ns(3.5 * SYNC_NS);
    cfl_core_reset(round);
    rel_trim_records(64);
  end

  // Reads and clears against increments, with the grandmaster quiet so that
  // only the probes move the counters
  wait_ns(2.0 * SYNC_NS);
  gm.enabled = 0;
  wait_ns(SYNC_NS);
  for (int kind = 0; kind < 3; kind++) begin
    cfl_sweep(kind);
    rel_trim_records(64);
  end
  gm.enabled = 1;

  // Bad frames among the traffic
  inst[0].keep_records = 1;
  cfl_balance();
  $display("counter_flush: %0d counter reads checked, %0d probes", cfl_reads_checked, cfl_sweep_probes);
  finish(1);
endtask
