  // Monitor and timing I/O
  //
  //   atw_mon_model                         faulty-bridge comparison run of one
  //                                         domain pair: configure(threshold_ns,
  //                                         persist), compare(diff, stepped),
  //                                         restart(), clear_fault()
  //   atw_pps_offset(ns)                    signed 1PPS offset of a nanoseconds
  //                                         value
  //   atw_pps_mean(sum, k)                  floor(sum / 2^k)
  //   atw_io_next_start(base, period, t)    first start S = base + n x period
  //                                         with S >= t
  //   atw_io_first_start(base, period, t0)  first start after an alignment
  //                                         that took the domain time t0
  //   atw_io_slot(s, t_prev2)               position of a start in the cycle
  //                                         whose clock two cycles earlier
  //                                         showed t_prev2: -1 not yet, 0 to 15
  //                                         its phase, 16 already past
  //
  // Times are atw_fine_t, periods whole nanoseconds.

  localparam atw_fine_t ATW_IO_WINDOW_LOW = 128'sd25 <<< 32;
  localparam atw_fine_t ATW_IO_WINDOW_HIGH = 128'sd75 <<< 31;
  localparam atw_fine_t ATW_IO_GAP = 128'sd1 <<< 32;
  localparam atw_fine_t ATW_IO_PHASE = 128'sd51200 <<< 16;
  localparam longint ATW_IO_GUARD_NS = 8192;

  class atw_mon_model;
    atw_fine_t threshold;
    int persist;
    int run;
    bit active;
    bit fault;
    int faults;
    int compares;
    int skipped;
    bit skip_next;

    function new();
      configure(50, 8);
      restart();
      fault = 0;
      faults = 0;
      compares = 0;
      skipped = 0;
    endfunction

    function void configure(longint threshold_ns, int persist_count);
      threshold = atw_fine_t'(threshold_ns) * ATW_FINE_PER_NS;
      persist = (persist_count == 0) ? 1 : persist_count;
    endfunction

    // Apply one comparison of primary minus secondary
    function void compare(atw_fine_t diff, bit stepped);
      atw_fine_t magnitude;
      if (stepped || skip_next) begin
        skip_next = 0;
        skipped++;
        return;
      end
      compares++;
      magnitude = (diff < 0) ? -diff : diff;
      if (magnitude <= threshold) begin
        run = 0;
        active = 0;
        return;
      end
      if (run < 16'hFFFF) run++;
      if (run == persist) begin
        active = 1;
        fault = 1;
        faults++;
      end
    endfunction

    // Domain reset or COMPARE_ENABLE cleared
    function void restart();
      run = 0;
      active = 0;
      skip_next = 1;
    endfunction

    function void clear_fault();
      fault = 0;
    endfunction
  endclass

  function automatic longint atw_pps_offset(longint ns);
    return (ns < 500_000_000) ? ns : ns - 1_000_000_000;
  endfunction

  function automatic longint atw_pps_mean(longint sum, int k);
    return sum >>> k;
  endfunction

  function automatic atw_fine_t atw_io_next_start(atw_fine_t base, longint period, atw_fine_t t);
    atw_fine_t step;
    atw_fine_t n;
    step = atw_fine_t'(period) * ATW_FINE_PER_NS;
    n = -atw_floor_div(base - t, step);
    return base + n * step;
  endfunction

  // Whole nanoseconds of t0 are used, as the alignment drops the fraction.
  // A base less than the guard ahead counts as passed.
  function automatic atw_fine_t atw_io_first_start(atw_fine_t base, longint period, atw_fine_t t0);
    atw_fine_t whole;
    atw_fine_t first;
    whole = atw_floor_div(t0, ATW_FINE_PER_NS) * ATW_FINE_PER_NS;
    if (base >= whole + atw_fine_t'(ATW_IO_GUARD_NS) * ATW_FINE_PER_NS) return base;
    first = atw_io_next_start(base, period, whole + 1);
    if (first < whole + atw_fine_t'(ATW_IO_GUARD_NS) * ATW_FINE_PER_NS) begin
      first = atw_io_next_start(base, period, whole + atw_fine_t'(ATW_IO_GUARD_NS) * ATW_FINE_PER_NS);
    end
    return first;
  endfunction

  function automatic int atw_io_slot(atw_fine_t s, atw_fine_t t_prev2);
    atw_fine_t offset;
    offset = s - t_prev2;
    if (offset >= ATW_IO_WINDOW_HIGH) return -1;
    if (offset < ATW_IO_WINDOW_LOW - ATW_IO_GAP) return 16;
    if (offset < ATW_IO_WINDOW_LOW) return 0;
    return int'((offset - ATW_IO_WINDOW_LOW) / ATW_IO_PHASE);
  endfunction
