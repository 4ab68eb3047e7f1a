// Monitor and timing I/O test helpers

// Monitor registers
localparam logic [15:0] R_MON_CFG = `ATW_WIN_MON + 16'h000;
localparam logic [15:0] R_MON_PRIMARY = `ATW_WIN_MON + 16'h004;
localparam logic [15:0] R_MON_SECONDARY = `ATW_WIN_MON + 16'h008;
localparam logic [15:0] R_MON_THRESHOLD = `ATW_WIN_MON + 16'h00C;
localparam logic [15:0] R_MON_PERSIST = `ATW_WIN_MON + 16'h010;
localparam logic [15:0] R_MON_PERIOD = `ATW_WIN_MON + 16'h014;
localparam logic [15:0] R_MON_STATUS = `ATW_WIN_MON + 16'h018;
localparam logic [15:0] R_MON_DIFF = `ATW_WIN_MON + 16'h01C;
localparam logic [15:0] R_MON_FAULTS = `ATW_WIN_MON + 16'h020;
localparam logic [15:0] R_MON_COMPARES = `ATW_WIN_MON + 16'h024;
localparam logic [15:0] R_PPS_DOMAIN = `ATW_WIN_MON + 16'h030;
localparam logic [15:0] R_PPS_AVG = `ATW_WIN_MON + 16'h034;
localparam logic [15:0] R_PPS_OFFSET = `ATW_WIN_MON + 16'h038;
localparam logic [15:0] R_PPS_LAST = `ATW_WIN_MON + 16'h03C;
localparam logic [15:0] R_PPS_EDGES = `ATW_WIN_MON + 16'h040;
localparam logic [15:0] R_PPS_AVERAGES = `ATW_WIN_MON + 16'h044;

// Timing I/O registers
function automatic logic [15:0] R_OUT(int k, int offset);
  return `ATW_WIN_IO + 16'(16'h20 * k) + 16'(offset);
endfunction

function automatic logic [15:0] R_GATE(int p, int offset);
  return `ATW_WIN_IO + 16'h100 + 16'(16'h20 * p) + 16'(offset);
endfunction

function automatic logic [15:0] R_EVENT_CFG(int k);
  return `ATW_WIN_IO + 16'h080 + 16'(4 * k);
endfunction

localparam logic [15:0] R_EVENT_INFO = `ATW_WIN_IO + 16'h090;
localparam logic [15:0] R_EVENT_FRAC = `ATW_WIN_IO + 16'h094;
localparam logic [15:0] R_EVENT_NS = `ATW_WIN_IO + 16'h098;
localparam logic [15:0] R_EVENT_SEC_LO = `ATW_WIN_IO + 16'h09C;
localparam logic [15:0] R_EVENT_SEC_HI = `ATW_WIN_IO + 16'h0A0;
localparam logic [15:0] R_EVENT_LEVEL = `ATW_WIN_IO + 16'h0A4;
localparam logic [15:0] R_EVENT_DROPS = `ATW_WIN_IO + 16'h0A8;
localparam logic [15:0] R_REALIGNS = `ATW_WIN_IO + 16'h0AC;

localparam int IO_NUM_GEN = 4 + NP;
localparam longint IO_ALIGN_CYCLES = 2500;

// ------------------------------------------------------------------
// Per-cycle record of instance 0, taken at the falling edge

localparam int HIST = 64;
atw_fine_t monio_tod[ND][HIST];
logic [3:0] monio_epoch[ND][HIST];
logic [3:0] monio_out[HIST];
logic [NP-1:0] monio_gate[HIST];
logic [4*NP-1:0] monio_phase[HIST];
longint monio_cycle;
bit monio_recording;

function automatic int hist_slot(longint c);
  return int'(c % HIST);
endfunction

task automatic monio_record();
  monio_recording = 1;
  forever begin
    @(negedge clk[0]);
    monio_cycle = inst[0].cycle;
    for (int d = 0; d < ND; d++) begin
      monio_tod[d][hist_slot(monio_cycle)] = inst[0].tod_fine(d);
      monio_epoch[d][hist_slot(monio_cycle)] = inst[0].vif.tod_epoch[4*d+:4];
    end
    monio_out[hist_slot(monio_cycle)] = inst[0].vif.periodic_out;
    monio_gate[hist_slot(monio_cycle)] = inst[0].vif.gate_start;
    monio_phase[hist_slot(monio_cycle)] = inst[0].vif.gate_phase;
    if (io_checking) io_check_cycle(monio_cycle);
  end
endtask

task automatic wait_until_cycle(longint target);
  while (inst[0].cycle < target) wait_cycles(0, 1);
endtask

// Load (CMD 1) or step (CMD 2) a domain clock, offset in signed seconds and ns
task automatic domain_command(int d, int command, longint sec, longint ns, logic [31:0] frac);
  while (ns >= 1_000_000_000) begin
    ns -= 1_000_000_000;
    sec++;
  end
  while (ns < 0) begin
    ns += 1_000_000_000;
    sec--;
  end
  apb_write(0, SET_FRAC(d), frac);
  apb_write(0, SET_NS(d), 32'(ns));
  apb_write(0, SET_SEC_LO(d), sec[31:0]);
  apb_write(0, SET_SEC_HI(d), {16'd0, sec[47:32]});
  apb_write(0, CMD(d), command);
endtask

// Time of domain d in the cycle just recorded
function automatic atw_fine_t domain_now(int d);
  return monio_tod[d][hist_slot(monio_cycle)];
endfunction

function automatic longint fine_to_whole_ns(atw_fine_t value);
  return longint'(atw_floor_div(value, ATW_FINE_PER_NS));
endfunction

// ------------------------------------------------------------------
// Start-time check of periodic outputs (0 to 3) and gates (4 on)

typedef struct {
  bit running;
  int domain;
  atw_fine_t base;
  longint period;
  longint width;
  bit aligned;
  bit late_reported;
  atw_fine_t align_from;
  longint align_cycle;
  atw_fine_t next;
  bit high;
  bit fall_free;
  atw_fine_t fall;
  int starts;
  int aligns;
  int errors;
  int phase_seen;
  atw_fine_t first_start;
} io_gen_t;

io_gen_t io_gen[IO_NUM_GEN];
bit io_checking;
int io_edges_checked;

function automatic string io_gen_name(int g);
  return (g < 4) ? $sformatf("periodic_out[%0d]", g) : $sformatf("gate_start[%0d]", g - 4);
endfunction

function automatic void io_gen_error(int g, string text);
  io_gen[g].errors++;
  if (io_gen[g].errors <= 8) inst[0].error($sformatf("%s: %s", io_gen_name(g), text));
endfunction

// Start the model of a generator as its ENABLE is written
function automatic void io_gen_start(int g, int domain, atw_fine_t base, longint period, longint width);
  io_gen[g].running = 1;
  io_gen[g].domain = domain;
  io_gen[g].base = base;
  io_gen[g].period = period;
  io_gen[g].width = width;
  io_gen[g].high = 0;
  io_gen[g].fall_free = 0;
  io_gen_realign(g, monio_cycle);
endfunction

function automatic void io_gen_stop(int g);
  io_gen[g].running = 0;
endfunction

function automatic void io_gen_realign(int g, longint c);
  io_gen[g].aligned = 0;
  io_gen[g].late_reported = 0;
  io_gen[g].align_from = monio_tod[io_gen[g].domain][hist_slot(c)];
  io_gen[g].align_cycle = c;
  io_gen[g].aligns++;
  if (io_gen[g].high) io_gen[g].fall_free = 1;
endfunction

function automatic void io_check_cycle(longint c);
  for (int g = 0; g < IO_NUM_GEN; g++) io_check_gen(g, c);
endfunction

function automatic void io_check_gen(int g, longint c);
  int d;
  atw_fine_t t_prev2;
  bit level;
  bit level_prev;
  bit rise;
  bit fall;
  int phase;
  int slot;
  if (!io_gen[g].running) return;
  d = io_gen[g].domain;
  t_prev2 = monio_tod[d][hist_slot(c - 2)];
  if (g < 4) begin
    level = monio_out[hist_slot(c)][g];
    level_prev = monio_out[hist_slot(c - 1)][g];
    rise = level && !level_prev;
    fall = !level && level_prev;
    phase = 0;
  end else begin
    level = monio_gate[hist_slot(c)][g-4];
    rise = level;
    fall = 0;
    phase = int'(monio_phase[hist_slot(c)][4*(g-4)+:4]);
  end

  // Align again after a step of the domain clock
  if (monio_epoch[d][hist_slot(c)] != monio_epoch[d][hist_slot(c - 1)]) io_gen_realign(g, c);

  // End of a pulse
  if (g < 4 && io_gen[g].high) begin
    if (io_gen[g].fall_free) begin
      if (fall) begin
        io_gen[g].high = 0;
        io_gen[g].fall_free = 0;
      end
    end else begin
      slot = atw_io_slot(io_gen[g].fall, t_prev2);
      if (slot >= 0) begin
        if (!fall) io_gen_error(g, $sformatf("no falling edge in cycle %0d, level %0b", c, level));
        io_gen[g].high = 0;
      end else if (fall) begin
        io_gen_error(g, $sformatf("falls in cycle %0d, %0.3f ns before the end of its width", c,
                                  fine_to_ns(io_gen[g].fall - t_prev2 - ATW_IO_WINDOW_LOW)));
        io_gen[g].high = 0;
      end
    end
  end else if (g < 4 && fall) begin
    io_gen_error(g, $sformatf("falls in cycle %0d without a pulse", c));
  end

  // First start after an alignment
  if (!io_gen[g].aligned) begin
    if (rise) begin
      atw_fine_t start;
      atw_fine_t earliest;
      atw_fine_t latest;
      start = atw_io_next_start(io_gen[g].base, io_gen[g].period, t_prev2 + ATW_IO_WINDOW_LOW - ATW_IO_GAP);
      slot = atw_io_slot(start, t_prev2);
      earliest = atw_io_first_start(io_gen[g].base, io_gen[g].period, io_gen[g].align_from);
      latest = atw_io_first_start(io_gen[g].base, io_gen[g].period,
                                  io_gen[g].align_from + atw_fine_t'(IO_ALIGN_CYCLES) * CYCLE_FINE);
      if (slot < 0 || slot > 15) begin
        io_gen_error(g, $sformatf("first start in cycle %0d is on no start time of the grid", c));
        return;
      end
      if (start < earliest || start > latest) begin
        io_gen_error(g, $sformatf("first start %0d ns after the alignment event, allowed %0d to %0d ns",
                                  fine_to_whole_ns(start - io_gen[g].align_from),
                                  fine_to_whole_ns(earliest - io_gen[g].align_from),
                                  fine_to_whole_ns(latest - io_gen[g].align_from)));
      end
      if (io_gen[g].high) io_gen_error(g, "pulse still high at the first start after an alignment");
      io_gen[g].aligned = 1;
      io_gen[g].first_start = start;
      io_gen[g].next = start;
    end else begin
      if (!io_gen[g].late_reported && c > io_gen[g].align_cycle + IO_ALIGN_CYCLES &&
          t_prev2 > atw_io_first_start(io_gen[g].base, io_gen[g].period,
                                       io_gen[g].align_from + atw_fine_t'(IO_ALIGN_CYCLES) * CYCLE_FINE)) begin
        io_gen[g].late_reported = 1;
        io_gen_error(g, $sformatf("no first start by cycle %0d after the alignment event in cycle %0d", c,
                                  io_gen[g].align_cycle));
      end
      return;
    end
  end

  // Every start of the grid in its own cycle, and no other
  slot = atw_io_slot(io_gen[g].next, t_prev2);
  if (slot < 0) begin
    if (rise) io_gen_error(g, $sformatf("start in cycle %0d, %0.3f ns before the next start time", c,
                                        fine_to_ns(io_gen[g].next - t_prev2 - ATW_IO_WINDOW_LOW)));
    return;
  end
  if (slot > 15) begin
    io_gen_error(g, $sformatf("start time %0d ns passed without a start", fine_to_whole_ns(io_gen[g].next)));
  end else if (!rise) begin
    io_gen_error(g, $sformatf("no start in cycle %0d for start time %0d ns", c, fine_to_whole_ns(io_gen[g].next)));
  end else begin
    io_edges_checked++;
    io_gen[g].starts++;
    io_gen[g].phase_seen |= 1 << slot;
    if (g >= 4 && phase != slot) io_gen_error(g, $sformatf("gate_phase %0d, expected %0d", phase, slot));
    if (g < 4) begin
      io_gen[g].high = 1;
      io_gen[g].fall_free = 0;
      io_gen[g].fall = io_gen[g].next + atw_fine_t'(io_gen[g].width) * ATW_FINE_PER_NS;
    end
  end
  io_gen[g].next += atw_fine_t'(io_gen[g].period) * ATW_FINE_PER_NS;
endfunction

function automatic void io_reset_models();
  for (int g = 0; g < IO_NUM_GEN; g++) begin
    io_gen[g] = '{default: 0};
  end
  io_checking = 0;
  io_edges_checked = 0;
endfunction

// Base time as clock fine units from seconds and nanoseconds
function automatic atw_fine_t io_time(longint sec, longint ns);
  return atw_fine_t'(sec) * ATW_FINE_PER_SEC + atw_fine_t'(ns) * ATW_FINE_PER_NS;
endfunction

// Write the settings of a periodic output with ENABLE clear, then enable it
task automatic io_out_setup(int k, int domain, atw_fine_t base, longint period, longint width);
  longint base_sec;
  longint base_ns;
  base_sec = longint'(atw_floor_div(base, ATW_FINE_PER_SEC));
  base_ns = fine_to_whole_ns(base - atw_fine_t'(base_sec) * ATW_FINE_PER_SEC);
  io_gen_stop(k);
  apb_write(0, R_OUT(k, 'h00), {29'd0, 2'(domain), 1'b0});
  apb_write(0, R_OUT(k, 'h04), 32'(base_ns));
  apb_write(0, R_OUT(k, 'h08), base_sec[31:0]);
  apb_write(0, R_OUT(k, 'h0C), {16'd0, base_sec[47:32]});
  apb_write(0, R_OUT(k, 'h10), period[31:0]);
  apb_write(0, R_OUT(k, 'h14), {30'd0, period[33:32]});
  apb_write(0, R_OUT(k, 'h18), 32'(width));
  io_gen[k].high = 0;
  io_gen_start(k, domain, base, period, width);
  apb_write(0, R_OUT(k, 'h00), {29'd0, 2'(domain), 1'b1});
endtask

task automatic io_gate_setup(int p, int domain, atw_fine_t base, longint cycle_ns);
  longint base_sec;
  longint base_ns;
  base_sec = longint'(atw_floor_div(base, ATW_FINE_PER_SEC));
  base_ns = fine_to_whole_ns(base - atw_fine_t'(base_sec) * ATW_FINE_PER_SEC);
  io_gen_stop(4 + p);
  apb_write(0, R_GATE(p, 'h00), {29'd0, 2'(domain), 1'b0});
  apb_write(0, R_GATE(p, 'h04), 32'(base_ns));
  apb_write(0, R_GATE(p, 'h08), base_sec[31:0]);
  apb_write(0, R_GATE(p, 'h0C), {16'd0, base_sec[47:32]});
  apb_write(0, R_GATE(p, 'h10), cycle_ns[31:0]);
  io_gen_start(4 + p, domain, base, cycle_ns, 0);
  apb_write(0, R_GATE(p, 'h00), {29'd0, 2'(domain), 1'b1});
endtask

// Fail when a generator produced fewer starts than the test needs
function automatic void io_need_starts(int g, int count);
  if (io_gen[g].starts < count) begin
    inst[0].error($sformatf("%s: %0d starts checked, at least %0d needed", io_gen_name(g), io_gen[g].starts,
                            count));
  end
endfunction
