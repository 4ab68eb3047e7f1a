// Event inputs with the glitch filter

typedef struct {
  int input_index;
  int domain;
  bit local_clock;
  atw_fine_t ts;
  logic [3:0] epoch;
} io_event_t;

io_event_t event_expect[$];
int event_filter[4];
int event_domain[4];
bit event_local[4];
atw_fine_t event_local_offset;
int events_checked;
int events_rejected;
real event_lag_min;
real event_lag_max;

task automatic event_configure(int k, int domain, bit local_clock, int filter);
  event_filter[k] = filter;
  event_domain[k] = domain;
  event_local[k] = local_clock;
  apb_write(0, R_EVENT_CFG(k), {16'(filter), 12'd0, local_clock, 2'(domain), 1'b1});
endtask

// Drive the inputs of mask high for a number of sampling edges
task automatic event_pulse(logic [3:0] mask, int edges);
  longint c0;
  atw_fine_t t_pin[4];
  real pin_delay;
  wait_cycles(0, 1);
  c0 = inst[0].cycle;
  pin_delay = 0.5 + 5.0 * urand();
  wait_ns(pin_delay);
  for (int k = 0; k < 4; k++) begin
    t_pin[k] = inst[0].tod_fine(event_domain[k]) + ns_to_fine(12.5 * (now_ns() - inst[0].edge_ns) / inst[0].period_ns);
  end
  if (edges == 0) begin
    inst[0].vif.event_in = inst[0].vif.event_in | mask;
    wait_ns(0.3);
    inst[0].vif.event_in = inst[0].vif.event_in & ~mask;
  end else begin
    inst[0].vif.event_in = inst[0].vif.event_in | mask;
    wait_until_cycle(c0 + edges);
    wait_ns(pin_delay);
    inst[0].vif.event_in = inst[0].vif.event_in & ~mask;
  end
  wait_until_cycle(c0 + 3);
  wait_cycles(0, 1);

  // The time shown in cycle c0 + 2 is the timestamp
  for (int k = 0; k < 4; k++) begin
    io_event_t e;
    real lag;
    if (!mask[k]) continue;
    if (edges < event_filter[k] + 1) begin
      events_rejected++;
      continue;
    end
    e.input_index = k;
    e.domain = event_domain[k];
    e.local_clock = event_local[k];
    e.ts = monio_tod[e.domain][hist_slot(c0 + 2)];
    e.epoch = monio_epoch[e.domain][hist_slot(c0 + 2)];
    lag = fine_to_ns(e.ts - t_pin[k]);
    if (lag < event_lag_min) event_lag_min = lag;
    if (lag > event_lag_max) event_lag_max = lag;
    if (e.local_clock) e.ts += event_local_offset;
    event_expect.push_back(e);
  end
  wait_cycles(0, 2 * (event_filter[0] + event_filter[1] + event_filter[2] + event_filter[3]) + 20);
endtask

// Pop every event and compare with the expected ones in order
task automatic event_drain(string what);
  logic [31:0] info;
  logic [31:0] word[4];
  logic [31:0] level;
  atw_fine_t ts;
  apb_read(0, R_EVENT_LEVEL, level);
  if (level != 32'(event_expect.size())) begin
    inst[0].error($sformatf("%s: EVENT_LEVEL %0d, expected %0d", what, level, event_expect.size()));
  end
  while (event_expect.size() > 0) begin
    io_event_t e;
    e = event_expect.pop_front();
    apb_read(0, R_EVENT_INFO, info);
    apb_read(0, R_EVENT_FRAC, word[0]);
    apb_read(0, R_EVENT_NS, word[1]);
    apb_read(0, R_EVENT_SEC_LO, word[2]);
    apb_read(0, R_EVENT_SEC_HI, word[3]);
    ts = atw_ts_to_fine('{sec: {word[3][15:0], word[2]}, ns: word[1][29:0], frac: word[0][15:0]});
    events_checked++;
    if (info[0] !== 1'b1 || info[12:11] != 2'(e.input_index) || info[10] != e.local_clock ||
        info[9:8] != 2'(e.domain) || (!e.local_clock && info[7:4] != e.epoch)) begin
      inst[0].error($sformatf("%s: EVENT_INFO %h, expected input %0d domain %0d LOCAL %0b epoch %0d", what, info,
                              e.input_index, e.domain, e.local_clock, e.epoch));
    end
    if (ts != e.ts) begin
      inst[0].error($sformatf("%s: input %0d timestamp %0d.%09d s + %0d/65536 ns, expected %0.4f ns off", what,
                              e.input_index, {word[3][15:0], word[2]}, word[1], word[0][15:0], fine_to_ns(ts - e.ts)));
    end
  end
  apb_read(0, R_EVENT_INFO, info);
  if (info[0] !== 1'b0) inst[0].error($sformatf("%s: event FIFO holds more events than expected (EVENT_INFO %h)", what, info));
endtask

// LocalClock minus domain 3, both from one snapshot
task automatic event_snapshot();
  logic [31:0] w[8];
  atw_time_t local_time;
  atw_time_t domain_time;
  apb_write(0, CLK_SNAPSHOT, 1);
  apb_read(0, CLK_LOCAL_FRAC, w[0]);
  apb_read(0, CLK_LOCAL_NS, w[1]);
  apb_read(0, CLK_LOCAL_SEC_LO, w[2]);
  apb_read(0, CLK_LOCAL_SEC_HI, w[3]);
  apb_read(0, TIME_FRAC(3), w[4]);
  apb_read(0, TIME_NS(3), w[5]);
  apb_read(0, TIME_SEC_LO(3), w[6]);
  apb_read(0, TIME_SEC_HI(3), w[7]);
  local_time = '{sec: {w[3][15:0], w[2]}, ns: w[1][29:0], frac: w[0]};
  domain_time = '{sec: {w[7][15:0], w[6]}, ns: w[5][29:0], frac: w[4]};
  event_local_offset = atw_time_to_fine(local_time) - atw_time_to_fine(domain_time);
  $display("io_event: LocalClock minus domain 3 is %0.4f ns", fine_to_ns(event_local_offset));
endtask

task automatic test_io_event();
  logic [31:0] drops;
  logic [31:0] irq_status;
  start_watchdog(1_000_000);
  io_power_up();
  events_checked = 0;
  events_rejected = 0;
  event_lag_min = 1.0e9;
  event_lag_max = -1.0e9;
  inst[0].vif.event_in = 0;

  // Domain 1 on the PTP timescale, domain 2 stepped back, domain 3 and LocalClock untouched
  domain_command(1, CMD_LOAD, PTP_EPOCH_SEC + 48'($urandom_range(1000)), $urandom_range(999_999_999), $urandom);
  domain_command(2, CMD_STEP, -1, 999_000_000, $urandom);
  wait_cycles(0, 20);
  event_snapshot();
  apb_write(0, IRQ_STATUS, 32'hFFFF_FFFF);

  // Each input alone: glitches of FILTER edges or fewer, pulses of FILTER + 1 and more
  event_configure(0, 0, 0, 0);
  event_configure(1, 1, 0, 3);
  event_configure(2, 2, 0, 10);
  event_configure(3, 3, 1, 1);
  for (int k = 0; k < 4; k++) begin
    $display("io_event: input %0d, domain %0d, LOCAL %0b, FILTER %0d", k, event_domain[k], event_local[k], event_filter[k]);
    for (int round = 0; round < 3; round++) begin
      if (event_filter[k] > 0) event_pulse(4'(1 << k), event_filter[k]);
      event_pulse(4'(1 << k), 0);
      event_pulse(4'(1 << k), event_filter[k] + 1);
      event_pulse(4'(1 << k), event_filter[k] + 2 + $urandom_range(20));
    end
    event_drain($sformatf("input %0d", k));
  end
  apb_read(0, IRQ_STATUS, irq_status);
  if (!irq_status[6]) inst[0].error("IRQ bit 6 not set by the events");

  // A step of domain 1 shows in the epoch of the next event
  domain_command(1, CMD_STEP, 0, 5_000, 0);
  wait_cycles(0, 10);
  event_pulse(4'b0010, 8);
  event_drain("after a step of domain 1");

  // Four inputs in one cycle leave in input order
  $display("io_event: four inputs in one cycle");
  for (int k = 0; k < 4; k++) event_configure(k, k, 0, 2);
  for (int round = 0; round < 3; round++) event_pulse(4'b1111, 6);
  event_drain("four inputs at once");

  // Overflow of the event FIFO
  $display("io_event: 18 events into the %0d-deep FIFO", 16);
  apb_write(0, R_EVENT_DROPS, 0);
  event_configure(0, 0, 0, 0);
  for (int n = 0; n < 18; n++) event_pulse(4'b0001, 3);
  while (event_expect.size() > 16) void'(event_expect.pop_back());
  apb_read(0, R_EVENT_DROPS, drops);
  if (drops != 2) inst[0].error($sformatf("EVENT_DROPS %0d, expected 2", drops));
  event_drain("full FIFO");

  $display("io_event: %0d events checked, %0d glitches rejected, lag behind the pin %0.2f to %0.2f ns", events_checked,
           events_rejected, event_lag_min, event_lag_max);
  if (events_checked < 40) inst[0].error($sformatf("only %0d events checked", events_checked));
  if (event_lag_min < 12.5 || event_lag_max > 25.0) inst[0].error("event lag outside 12.5 ns to 25 ns");
  finish(1);
endtask
