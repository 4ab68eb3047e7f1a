// Software and event FIFOs filled past the brim

localparam int FULL_SW_TS_TAG = 'h120;
localparam int FULL_SW_TS_FRAC = 'h124;
localparam int FULL_SW_TS_NS = 'h128;
localparam int FULL_SW_TS_SEC_LO = 'h12C;
localparam int FULL_SW_TS_SEC_HI = 'h130;
localparam int FULL_SW_TS_LEVEL = 'h134;
localparam int FULL_SW_DROP = 'h148;
localparam logic [15:0] FULL_ETHERTYPE = 16'h88B5;

// Egress of each MAC frame, by serial, as seen at PHY TX
longint full_tx_cycle[int];
int full_tx_phase[int];
int full_tx_order[$];
int full_sw_checked;
atw_link full_link;

task automatic full_tx_monitor(int p);
  atw_bytes_t frame;
  longint cycle;
  int phase;
  real edge_ns;
  real depart_ns;
  atw_fine_t tod[ND];
  bit err;
  int serial;
  forever begin
    review_next_tx(p, frame, cycle, phase, edge_ns, depart_ns, tod, err);
    if (frame.size() < 18 || atw_get(frame, 12, 2) != FULL_ETHERTYPE) continue;
    serial = int'(atw_get(frame, 14, 4));
    full_tx_cycle[serial] = cycle;
    full_tx_phase[serial] = phase;
    full_tx_order.push_back(serial);
  end
endtask

// Queue MAC frames with sw_req, serials first to first + count - 1
task automatic full_send(int p, int first, int count, logic [15:0] tag_base);
  for (int n = first; n < first + count; n++) begin
    atw_mac_frame f;
    f = inst[0].mac_data_frame(p, $urandom_range(128, 64), n);
    f.sw_req = 1;
    f.sw_tag = tag_base + 16'(n);
    inst[0].mac_send(p, f);
  end
endtask

// Wait until PHY TX has shown a number of frames, then for the FIFO push
task automatic full_wait_tx(int frames, string what);
  longint limit;
  limit = inst[0].cycle + 200 * longint'(frames) + 2000;
  while (full_tx_order.size() < frames && inst[0].cycle < limit) wait_cycles(0, 16);
  if (full_tx_order.size() < frames) begin
    inst[0].error($sformatf("%s: only %0d of %0d frames reached PHY TX", what, full_tx_order.size(), frames));
  end
  wait_cycles(0, 40);
endtask

// Pop one software entry and compare it with the frame of that serial
task automatic full_pop_sw(int p, int serial, logic [15:0] tag_base, string what);
  logic [31:0] tag;
  logic [31:0] word[4];
  atw_ts_t seen;
  atw_ts_t expected;
  apb_read(0, PORT_REG(p, FULL_SW_TS_TAG), tag);
  apb_read(0, PORT_REG(p, FULL_SW_TS_FRAC), word[0]);
  apb_read(0, PORT_REG(p, FULL_SW_TS_NS), word[1]);
  apb_read(0, PORT_REG(p, FULL_SW_TS_SEC_LO), word[2]);
  apb_read(0, PORT_REG(p, FULL_SW_TS_SEC_HI), word[3]);
  if (tag[31] !== 1'b1) begin
    inst[0].error($sformatf("%s: SW_TS_TAG %h has VALID clear, expected the entry of frame %0d", what, tag, serial));
    return;
  end
  if (tag[15:0] !== tag_base + 16'(serial)) begin
    inst[0].error($sformatf("%s: SW_TS_TAG %h, expected tag %h of frame %0d", what, tag, tag_base + 16'(serial),
                            serial));
  end
  if (!full_tx_cycle.exists(serial)) begin
    inst[0].error($sformatf("%s: frame %0d was not seen at PHY TX", what, serial));
    return;
  end
  full_sw_checked++;
  seen = '{sec: {word[3][15:0], word[2]}, ns: word[1][29:0], frac: word[0][15:0]};
  expected = atw_fine_to_ts(inst[0].egress_ts(p, full_tx_cycle[serial], full_tx_phase[serial]));
  if (seen !== expected) begin
    inst[0].error($sformatf("%s: frame %0d timestamp %0d s %0d ns %0d/65536, expected %0d s %0d ns %0d/65536 (%0.4f ns off)",
                            what, serial, seen.sec, seen.ns, seen.frac, expected.sec, expected.ns, expected.frac,
                            fine_to_ns(atw_ts_to_fine(seen) - atw_ts_to_fine(expected))));
  end
endtask

task automatic full_expect_empty(int p, string what);
  logic [31:0] tag;
  apb_read(0, PORT_REG(p, FULL_SW_TS_TAG), tag);
  if (tag[31] !== 1'b0) inst[0].error($sformatf("%s: SW_TS_TAG %h has VALID set, expected an empty FIFO", what, tag));
endtask

task automatic full_check_register(logic [15:0] addr, logic [31:0] expected, string what);
  logic [31:0] value;
  apb_read(0, addr, value);
  $display("fifo_full: %s %0d, expected %0d", what, value, expected);
  if (value !== expected) inst[0].error($sformatf("%s reads %0d, expected %0d", what, value, expected));
endtask

task automatic full_check_irq(int bit_index, bit expected, string what);
  logic [31:0] status;
  apb_read(0, IRQ_STATUS, status);
  if (status[bit_index] !== expected) begin
    inst[0].error($sformatf("%s: IRQ_STATUS %h, bit %0d expected %0b", what, status, bit_index, expected));
  end
endtask

// Software timestamp FIFO of one port
task automatic full_software(int p, int extra);
  logic [15:0] tag_base;
  atw_ivl_t latency;
  int total;
  tag_base = 16'($urandom);
  total = FIFO_DEPTH + extra;
  latency = atw_ivl_t'($urandom_range(400 * 65536, 1));
  apb_write(0, PORT_REG(p, TX_LAT_1G), 32'(latency));
  inst[0].tx_lat[p] = latency;
  apb_write(0, PORT_REG(p, FULL_SW_DROP), 0);

  // Take the LocalClock origin from checked ingress timestamps
  full_link = new("full_link");
  full_link.set_delay(100.0, 0.0);
  inst[0].rx_wire[p] = full_link.up;
  send_noise(full_link.up, 2, 128);
  wait_ns(5000.0);
  if (!inst[0].local_valid || inst[0].ts_checked[p] < 1) begin
    inst[0].error($sformatf("LocalClock origin not found, %0d ingress timestamps checked", inst[0].ts_checked[p]));
  end
  $display("fifo_full: LocalClock origin at cycle %0d, %0d later ingress timestamps checked, reset released at cycle %0d",
           inst[0].local_zero, inst[0].ts_checked[p], inst[0].release_cycle);

  apb_write(0, IRQ_STATUS, 32'hFFFF_FFFF);
  fork
    full_tx_monitor(p);
  join_none

  // Fill to the brim
  $display("fifo_full: port %0d, %0d frames with sw_req into the %0d-deep software FIFO", p, FIFO_DEPTH, FIFO_DEPTH);
  full_send(p, 0, FIFO_DEPTH, tag_base);
  full_wait_tx(FIFO_DEPTH, "brim");
  full_check_register(PORT_REG(p, FULL_SW_TS_LEVEL), FIFO_DEPTH, "SW_TS_LEVEL at the brim");
  full_check_register(PORT_REG(p, FULL_SW_DROP), 0, "SW_DROP at the brim");
  full_check_irq(8, 0, "brim");
  full_check_irq(5, 1, "brim");

  // Overflow by extra frames
  $display("fifo_full: %0d more frames with sw_req", extra);
  full_send(p, FIFO_DEPTH, extra, tag_base);
  full_wait_tx(total, "overflow");
  full_check_register(PORT_REG(p, FULL_SW_DROP), extra, "SW_DROP after the overflow");
  full_check_register(PORT_REG(p, FULL_SW_TS_LEVEL), FIFO_DEPTH, "SW_TS_LEVEL after the overflow");
  full_check_irq(8, 1, "overflow");

  // Pop the first FIFO_DEPTH frames in PHY TX order
  $display("fifo_full: popping the software FIFO");
  for (int k = 0; k < FIFO_DEPTH; k++) begin
    if (k >= full_tx_order.size()) break;
    if (full_tx_order[k] != k) inst[0].error($sformatf("PHY TX frame %0d carries serial %0d", k, full_tx_order[k]));
    full_pop_sw(p, k, tag_base, $sformatf("software entry %0d", k));
  end
  full_expect_empty(p, "after the full FIFO");
  full_check_register(PORT_REG(p, FULL_SW_TS_LEVEL), 0, "SW_TS_LEVEL after the pops");

  // Recover with one more frame
  $display("fifo_full: one more frame after the overflow");
  apb_write(0, IRQ_STATUS, 32'hFFFF_FFFF);
  full_send(p, total, 1, tag_base);
  full_wait_tx(total + 1, "recovery");
  full_check_register(PORT_REG(p, FULL_SW_TS_LEVEL), 1, "SW_TS_LEVEL after recovery");
  full_pop_sw(p, total, tag_base, "recovery entry");
  full_expect_empty(p, "after recovery");
  full_check_register(PORT_REG(p, FULL_SW_DROP), extra, "SW_DROP after recovery");
  apb_write(0, PORT_REG(p, FULL_SW_DROP), 32'hFFFF_FFFF);
  full_check_register(PORT_REG(p, FULL_SW_DROP), 0, "SW_DROP after a write of all ones");
  full_check_irq(8, 0, "recovery");
  full_check_irq(5, 1, "recovery");
  if (inst[0].mac_frames_checked[p] != total + 1) begin
    inst[0].error($sformatf("port %0d: %0d MAC frames matched at PHY TX, expected %0d", p,
                            inst[0].mac_frames_checked[p], total + 1));
  end
endtask

// Event FIFO on one input
task automatic full_events(int k, int domain, int extra);
  int total;
  int filter;
  total = FIFO_DEPTH + extra;
  filter = 1 + $urandom_range(3);
  inst[0].vif.event_in = 0;
  event_expect.delete();
  event_configure(k, domain, 0, filter);
  apb_write(0, R_EVENT_DROPS, 0);
  apb_write(0, IRQ_STATUS, 32'hFFFF_FFFF);

  // Fill to the brim
  $display("fifo_full: input %0d, domain %0d, FILTER %0d, %0d events into the %0d-deep event FIFO", k, domain, filter,
           FIFO_DEPTH, FIFO_DEPTH);
  for (int n = 0; n < FIFO_DEPTH; n++) event_pulse(4'(1 << k), filter + 2 + $urandom_range(6));
  full_check_register(R_EVENT_LEVEL, FIFO_DEPTH, "EVENT_LEVEL at the brim");
  full_check_register(R_EVENT_DROPS, 0, "EVENT_DROPS at the brim");
  full_check_irq(6, 1, "events at the brim");

  // Overflow, then keep only the first FIFO_DEPTH expectations
  $display("fifo_full: %0d more events", extra);
  for (int n = 0; n < extra; n++) event_pulse(4'(1 << k), filter + 2 + $urandom_range(6));
  if (event_expect.size() != total) begin
    inst[0].error($sformatf("event model holds %0d events, expected %0d", event_expect.size(), total));
  end
  while (event_expect.size() > FIFO_DEPTH) void'(event_expect.pop_back());
  full_check_register(R_EVENT_DROPS, extra, "EVENT_DROPS after the overflow");
  full_check_register(R_EVENT_LEVEL, FIFO_DEPTH, "EVENT_LEVEL after the overflow");

  // Pop every event, then VALID clear
  $display("fifo_full: popping the event FIFO");
  event_drain("event FIFO after the overflow");

  // Recover with one more event
  $display("fifo_full: one more event after the overflow");
  event_pulse(4'(1 << k), filter + 2);
  event_drain("event after recovery");
  full_check_register(R_EVENT_DROPS, extra, "EVENT_DROPS after recovery");
endtask

task automatic test_fifo_full();
  int port;
  int input_index;
  int domain;
  int sw_extra;
  int event_extra;
  start_watchdog(400_000);
  port = NP - 1;
  input_index = $urandom_range(3);
  domain = ND - 1;
  sw_extra = 3 + $urandom_range(2);
  event_extra = 3 + $urandom_range(2);
  full_sw_checked = 0;
  events_checked = 0;
  events_rejected = 0;
  event_lag_min = 1.0e9;
  event_lag_max = -1.0e9;
  $display("fifo_full: %0d ports, %0d domains, FIFO depth %0d", NP, ND, FIFO_DEPTH);

  // Bring up one port with its link, no peers
  inst[0].link_up[port] = 1;
  io_power_up();
  wait_cycles(0, 100);

  full_software(port, sw_extra);
  full_events(input_index, domain, event_extra);

  $display("fifo_full: %0d software entries and %0d events checked, overflow by %0d and %0d", full_sw_checked,
           events_checked, sw_extra, event_extra);
  if (full_sw_checked != FIFO_DEPTH + 1) begin
    inst[0].error($sformatf("%0d software entries checked, expected %0d", full_sw_checked, FIFO_DEPTH + 1));
  end
  if (events_checked != FIFO_DEPTH + 1) inst[0].error($sformatf("%0d events checked, expected %0d", events_checked,
                                                                FIFO_DEPTH + 1));
  finish(1);
endtask
