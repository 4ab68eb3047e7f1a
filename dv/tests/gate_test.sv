// Gate-cycle starts far from the epoch

// Offset that puts the domain time a little before a multiple of the 10 ms cycle
function automatic longint gate_lead_offset(atw_fine_t now, longint lead_ns);
  longint position;
  position = fine_to_whole_ns(now) % 10_000_000;
  return (10_000_000 - lead_ns - position + 10_000_000) % 10_000_000;
endfunction

task automatic test_gate();
  localparam int SETTINGS = 4;
  localparam longint CYCLE_NS[4] = '{31_250, 1_000_000, 250_000, 10_000_000};
  localparam bit SPEED_1G[4] = '{1, 1, 0, 0};
  localparam int NEED_STARTS[4] = '{90, 3, 10, 3};
  atw_fine_t now;
  logic [31:0] starts;
  logic [31:0] realigns;
  longint offset;
  start_watchdog(1_500_000);
  io_power_up();

  // Run a gate on every port, cycling through the four settings
  for (int p = 0; p < NP; p++) begin
    inst[0].speed_1g[p] = SPEED_1G[p%SETTINGS];
    inst[0].link_up[p] = 1;
  end

  // Domain 0 on the PTP timescale, 100 us before a multiple of every cycle
  domain_command(0, CMD_LOAD, PTP_EPOCH_SEC + 48'($urandom_range(1_000_000)), 0, $urandom);
  wait_cycles(0, 20);
  now = domain_now(0);
  domain_command(0, CMD_STEP, 0, gate_lead_offset(now, 100_000 - 20_000 + $urandom_range(20_000)), $urandom);
  wait_cycles(0, 20);
  io_checking = 1;
  $display("gate: domain 0 at %0d.%09d s, base time 0", fine_to_whole_ns(domain_now(0)) / 1_000_000_000,
           fine_to_whole_ns(domain_now(0)) % 1_000_000_000);
  for (int p = 0; p < NP; p++) begin
    $display("gate: port %0d cycle %0d ns at %s", p, CYCLE_NS[p%SETTINGS],
             SPEED_1G[p%SETTINGS] ? "1 Gb/s" : "100 Mb/s");
    io_gate_setup(p, 0, 0, CYCLE_NS[p%SETTINGS]);
  end
  wait_ns(1_200_000.0);

  // Forward step by whole seconds and a fraction, then a step back
  for (int round = 0; round < 2; round++) begin
    now = domain_now(0);
    offset = gate_lead_offset(now + ns_to_fine(1000.0), 80_000 + $urandom_range(10_000));
    if (round == 0) begin
      $display("gate: step of domain 0 by +%0d s %0d ns", 37, offset);
      domain_command(0, CMD_STEP, 37, offset, $urandom);
    end else begin
      $display("gate: step of domain 0 by %0d ns", offset - 10_000_000);
      domain_command(0, CMD_STEP, 0, offset - 10_000_000, $urandom);
    end
    wait_ns(1_200_000.0);
  end

  io_checking = 0;
  io_report("gate");
  for (int p = 0; p < NP; p++) begin
    apb_read(0, R_GATE(p, 'h14), starts);
    $display("gate: port %0d GATE_STARTS %0d, checked %0d", p, starts, io_gen[4+p].starts);
    if (starts != 32'(io_gen[4+p].starts)) inst[0].error($sformatf("port %0d GATE_STARTS %0d, %0d starts seen", p, starts,
                                                                 io_gen[4+p].starts));
  end
  apb_read(0, R_REALIGNS, realigns);
  $display("gate: REALIGNS %0d", realigns);
  for (int p = 0; p < NP; p++) io_need_starts(4 + p, NEED_STARTS[p%SETTINGS]);
  finish(1);
endtask
