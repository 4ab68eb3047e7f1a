// Periodic and 1PPS outputs

// Set a domain increment of 12.5 ns scaled by (1 + ppm x 1e-6)
task automatic io_set_rate(int d, real ppm);
  real inc;
  longint whole;
  inc = 12.5 * (1.0 + ppm * 1.0e-6);
  whole = longint'($floor(inc));
  apb_write(0, INC_NS(d), 32'(whole));
  apb_write(0, INC_FRAC(d), 32'(longint'((inc - real'(whole)) * 4294967296.0)));
endtask

// Power up one instance with every domain enabled and the per-cycle record running
task automatic io_power_up();
  hops = 1;
  power_up(1);
  apb_write(0, CLOCK_ID_LO, inst[0].clock_id[31:0]);
  apb_write(0, CLOCK_ID_HI, inst[0].clock_id[63:32]);
  inst[0].clock_id_written = 1;
  for (int d = 0; d < ND; d++) apb_write(0, DOM_CFG(d), dom_cfg_value(1, d));
  io_reset_models();
  fork
    monio_record();
  join_none
  wait_cycles(0, 20);
endtask

function automatic void io_report(string test);
  for (int g = 0; g < IO_NUM_GEN; g++) begin
    if (io_gen[g].aligns == 0) continue;
    $display("%s: %s domain %0d period %0d ns: %0d starts checked, %0d alignments, phases seen %h, %0d errors", test,
             io_gen_name(g), io_gen[g].domain, io_gen[g].period, io_gen[g].starts, io_gen[g].aligns,
             io_gen[g].phase_seen, io_gen[g].errors);
  end
  $display("%s: %0d start edges checked", test, io_edges_checked);
endfunction

task automatic test_io_out();
  atw_fine_t now0;
  atw_fine_t now3;
  logic [31:0] status;
  logic [31:0] realigns;
  start_watchdog(3_000_000);
  io_power_up();

  // Domain 0 near the PTP epoch, 60 us before a whole second; domains 1 and 2 fast and slow
  domain_command(0, CMD_LOAD, PTP_EPOCH_SEC + 48'($urandom_range(1000)), 1_000_000_000 - 60_000, $urandom);
  io_set_rate(1, 80.0);
  io_set_rate(2, -80.0);
  domain_command(1, CMD_STEP, 1, $urandom_range(999_999_999), $urandom);
  domain_command(3, CMD_LOAD, 100, $urandom_range(999_999_999), $urandom);
  wait_cycles(0, 20);
  io_checking = 1;

  // 1PPS on domain 0, periodic on 1 and 2, start ahead of time on 3
  now0 = domain_now(0);
  now3 = domain_now(3);
  $display("io_out: 1PPS on domain 0 at %0d s, periodic outputs on domains 1 to 3", fine_to_whole_ns(now0) / 1_000_000_000);
  io_out_setup(0, 0, atw_io_next_start(0, 1_000_000_000, now0) - io_time(5, 0), 1_000_000_000, 2_000);
  io_out_setup(1, 1, io_time(0, 123_457), 10_007, 3_001);
  io_out_setup(2, 2, 0, 1_000, 25);
  io_out_setup(3, 3, io_time(0, fine_to_whole_ns(now3) + 30_000), 12_345, 6_000);
  wait_ns(120_000.0);
  apb_read(0, R_OUT(1, 'h1C), status);
  $display("io_out: OUT_STATUS(1) %h", status);

  // A domain reset leaves the outputs alone
  $display("io_out: domain reset of domains 1 and 2");
  apb_write(0, DOM_RESET, 32'h6);
  wait_cycles(0, 40);
  apb_write(0, DOM_RESET, 0);
  wait_ns(40_000.0);

  // Steps while the outputs run, one of them inside a pulse
  $display("io_out: steps of domains 1 and 2, load of domain 0 before the next second");
  while (!inst[0].vif.periodic_out[1]) wait_cycles(0, 1);
  wait_cycles(0, 20);
  domain_command(1, CMD_STEP, 0, 2_345_678, $urandom);
  domain_command(2, CMD_STEP, -1, 999_990_000, 0);
  now0 = domain_now(0);
  domain_command(0, CMD_LOAD, fine_to_whole_ns(now0) / 1_000_000_000 + 2, 1_000_000_000 - 40_000, $urandom);
  wait_ns(80_000.0);

  // Longest output period: a start one period after a base 2^34 - 1 ns back
  $display("io_out: period 2^34 - 1 ns on domain 3");
  now3 = domain_now(3);
  io_out_setup(3, 3, io_time(0, fine_to_whole_ns(now3) - ((64'd1 << 34) - 1) + 40_000), (64'd1 << 34) - 1, 5_000);
  wait_ns(70_000.0);

  io_checking = 0;
  apb_read(0, R_REALIGNS, realigns);
  io_report("io_out");
  $display("io_out: REALIGNS %0d", realigns);
  io_need_starts(0, 2);
  io_need_starts(1, 15);
  io_need_starts(2, 200);
  io_need_starts(3, 10);
  if (io_gen[3].first_start == 0) inst[0].error("no start with the longest period");
  if (realigns == 0) inst[0].error("REALIGNS did not count");
  finish(1);
endtask
