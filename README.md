# Atwater-PTP

Atwater-PTP is an IEEE Std 802.1AS-2020 time-synchronization subsystem for the
ports of an industrial TSN bridge. It sits between each port's MAC and its PHY
adapter, timestamps event messages at the PHY reference plane, runs peer delay,
Sync relay, servo and announce handling in hardware, and keeps a free-running
LocalClock and up to four domain clocks. It is written in Verilog-2005 for one
80 MHz clock on IHP SG13G2.

```
              +------------------------------- atw_ptp -------------------------------+
  APB4 ------>| atw_regs                                                               |
              |    |  register bus to every unit                                       |
              |  atw_clk ---- LocalClock, domain clocks ----> TSUs, I/O, tod_* outputs |
              |    ^                                                                   |
              |  atw_servo <-- samples -- atw_sync <---- atw_pdelay      atw_bmca      |
              |      \               \       ^   \          ^    \       ^    \        |
              |       +-- atw_arith --+      |    TX requests      |     descriptors   |
              |                              |         |           |         |         |
              |   per port (atw_port) x NUM_PORTS      v                     v         |
  PHY RX ---->|  atw_port_rx + atw_tsu (ingress) --descriptors--> engines  atw_trace   |--> MAC RX
  PHY TX <----|  atw_edit <-- atw_port_tx (arbiter, builder, MAC mux) <-- engines      |<-- MAC TX
              |  atw_mon, atw_io: monitor, periodic outputs, events, gate starts      |
              +------------------------------------------------------------------------+
```

## Features

Each feature below is exercised by a test that passes in `make test`.

- Four 16-bit frame streams per port for 1 Gb/s and 100 Mb/s. MAC RX repeats PHY
  RX six cycles later with the LocalClock ingress timestamp (`passthrough`).
- Ingress parser for untagged, one- and two-tag layer-2 frames and for UDP 319/320
  over IPv4 and IPv6, with the FCS, version, length, domain, sdoId and reserved
  checks and one counter per rejection reason (`corpus`).
- Ingress and egress timestamps at 0.78125 ns from the PHY phase, with per-speed
  latency and Sync-only asymmetry (`passthrough`, `asymmetry`).
- Peer delay on CMLDS, initiator and responder, with neighborRateRatio, a
  median or minimum selector ahead of an outlier gate, lost-response and
  multiple-responder handling (`pdelay`, `two_responders`, `pdelay_outlier`,
  `pdelay_select`). The initiator takes one-step and two-step responders, and
  a port can answer one-step (`pdelay_one_step`).
- Two-step Sync relay and grandmaster origination, corrections within one LSB of
  the reference model, sequence rules and receipt timeout (`relay`,
  `neighbour_restart`, `two_domains`).
- Servo with step by the full offset, PI loop through the shared multiplier,
  proportional hold over lost samples (`P_HOLD`),
  median selector and outlier gate, holdover, the PTSF-lossSync,
  PTSF-unusable and PTSF-syncUncertain flags, and step epochs (`servo`,
  `servo_full_gain`, `servo_acquire`, `step_pending`).
- Announce qualification, external port configuration, data-set comparison
  that demotes a failing source, gPTP-capable and message interval request
  Signaling with the oneStepReceiveCapable flag, and pathTrace relay through
  the per-port trace store (`bmca`, `trace`, `announce_trace`). Automatic
  roles across a line of instances with a better grandmaster appearing and the
  old one leaving, rogue Announces and pathTrace loops, and external port
  configuration (`bmca_line`, `bmca_rogue`, `bmca_external`).
- Pdelay_Resp spacing and a bounded turn for waiting MAC frames (`pdelay_flood`).
- Egress editing of one-step Sync and Pdelay_Resp, including a seconds rollover
  during the edit, and the transparent clock with rateRatio-scaled residence
  for layer-2, IPv4 and IPv6 frames with up to two VLAN tags, all exact against
  the reference model under multiplier load and PHY TX stalls (`edit`, a unit
  test of the editor, TSU, builder and arithmetic engine).
- One-step Sync as grandmaster and relay, one-step Pdelay_Resp, and the
  transparent clock at the top level under PHY TX backpressure
  (`one_step_sync`, `pdelay_one_step`, `tc_transit`, `onestep_rollover`,
  `tx_backpressure`).
- Full FIFOs: floods of every descriptor class on every port with the drop
  counts checked against the service bound (`fifo_brim_small`,
  `fifo_brim_large`), and the software timestamp and event FIFOs filled past
  full at depths 8 and 64 with the overflow counted exactly
  (`fifo_full_small`, `fifo_full_large`).
- Storage in SRAM macros through the RAM wrappers at every size: per port a
  descriptor store with slot queues and a free list, read by the engines over
  consecutive cycles (`desc`), a TX body memory written when a request is
  posted and held until the builder has sent the frame (`relay`,
  `tx_backpressure`), and the two-step record and software timestamp stores
  (`tsu`). `atw_port` takes its port index as a pin, so one module serves
  every port. The directed tests of DR-21 at 4 and 8 ports (`desc_fill`,
  `desc_fill_large`) and of DR-19 (`tx_body_hold`) pass.
- Engine records of the peer delay and sync engines in one memory per engine,
  read into the working register at the start of a job and written back at
  its end, with a valid bit per record in flip-flops that core, port and
  domain resets clear (`resets`, `sync`, `pdelay`). Deadlines, timers and
  published results stay in flip-flops, and a Sync that arrives within a few
  cycles of its receipt deadline raises no timeout (`receipt_deadline`).
- Statistics counters of the peer delay, sync and BMCA register blocks in one
  two-port SRAM per block, with a pending count and a zero flag per counter
  and a flusher, exact when read in the first cycle after a core reset or a
  clearing write (`regs`, `counter_flush`).
- One shared edge-time datapath for the timing generators and one shared step
  and slew unit for the domain clocks (`io_out`, `gate`, `gate_large`, `clk`).
- One BMCA receipt, comparison and interval datapath that visits the ports
  and domains in turn (`bmca`, `bmca_line`, `bmca_rogue`, `bmca_external`).
- Every handshake and reset that crosses a unit boundary, other than the
  multiplier and divider grants, is cut by a register: the engine front end
  pops records into a two-entry landing buffer, the descriptor, body, trace
  and TX request grants are chosen a cycle ahead, and each unit takes port
  resets and epochs through its own input register (DR-22, `service_flood`,
  `trace`, `desc`, `relay`, `resets`).
- One timestamp adder per TSU, egress first, so a port can start a frame in
  each direction in the same cycle (`tsu`, `same_cycle_sof`,
  `same_cycle_sof_small`, `same_cycle_sof_large`). A two-step egress record is
  committed only when its frame has left PHY TX without `err` (`tsu`), and the
  parser writes descriptor words as it produces them (`desc`, `desc_fill`).
- An APB access reaches each unit through one bus register of its own and
  answers through one read data register (`regs`).
- Responder timestamps held behind MAC and transit frames and PHY TX stalls,
  checked against the PHY adapter's own record of each frame
  (`pdelay_resp_timing`).
- Core, port and domain resets with reset epochs (`resets`). An item that
  waits across sixteen or more step or reset epoch advances of its domain, a
  received frame's descriptor included, is still treated as stale
  (`step_wrap`, `step_wrap_desc`).
- APB4 register map with coherent multi-word reads, interrupts and counters
  (`regs`), and the C header `sw/atw_ptp_regs.h`.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, streams, timestamps, number formats, resets, protocol rules and the register map |
| doc/verification.rst | Testbench, reference model, tests and what they check |
| doc/models.rst | Model checking of the timestamp pairing rules |
| doc/design_review.rst | Review findings, fixes and the tests that cover them |
| doc/layout.rst | Unit layout flow, port budgets and layout results |
| sw/atw_ptp_regs.h | C register header |

## Running

The test command, which CI runs, is:

```
make lint elab formal test mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and on 2/1/8 and 8/4/64 ports, domains and FIFO depth, then `verible-verilog-format --verify` with rtl/verible.flags on every rtl/*.v file; waivers with reasons are in rtl/lint.vlt |
| `make elab` | Yosys (read_slang) elaborates the default build and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | Every test in dv/tests.list, each on the build and size its line names, then tshark on every captured egress frame; `TEST=name`, `SEED=n` and `HOPS=n` select one run, for example `make test TEST=chain HOPS=4 SEED=3` |
| `make test-long` | The long tests of dv/tests_long.list (storm, four-domain chain, faulty bridge, one-step, mixed and eight-hop chains), each with a wall-clock limit of six hours (`TIMEOUT`, in seconds); `make test-long TEST=storm SEED=9` runs one of them, and `make test TEST=storm` runs it with the one-hour limit of `make test` |
| `make regress SEEDS=n` | Every top-level line of dv/tests.list on *n* seeds of its own, the line's seed x 1000 + 1 to + *n*. Each run prints its seed and the `make test TEST=<name> SEED=<seed>` line that repeats it, and the last line counts the runs and the failures; `TEST` selects lines |
| `make mutants` | Every row of dv/mutants/mutants.tsv against its test, on the builds of `make test` with `+MUTANT=<id>`, and the SymbiYosys miter of every row marked equivalent (dv/mutants/equiv, scripts/mutants_equiv.py). A pass of the test in `make test` on the same build is its baseline, otherwise the test runs first with `+MUTANT=0`; `ROWS="3 17"` selects rows and `MUTANTS=unit` the rows whose tests are all unit testbenches. It closes with the count of rows killed, proved equivalent (tool), waived and survived, and fails when a row is neither killed, proved nor waived or when more than two rows are waived |
| `make model` | Rumur on the three pairing models |
| `make formal` | SymbiYosys proofs of the round-robin arbiter, arithmetic engine, LocalClock and domain clocks, editor framing and frame length, FIFO (flop and RAM variants), descriptor store, TX body memory, timestamp store, TSU two-step records and engine front end, one harness and .sby file per unit in dv/formal (scripts/run_formal.sh); a task passes only on PASS, and a listed known issue is reported instead of failing. The proofs and their assumptions are described in doc/verification.rst, section Formal proofs |
| `make formal-long` | The proofs of dv/formal/long, which take too long for CI: the descriptor store's slot properties and data checks at the product sizes. It runs and reports like `make formal` and is not part of CI |
| `make synth` | Yosys synthesis of the default build with the OpenROAD-flow-scripts step for IHP SG13G2 (syn/config.mk, one ABC run per unit with the area script), then OpenSTA at the slow corner and 80 MHz (syn/constraint.sdc, syn/sta.tcl), then a generic-gate size of each unit with its multipliers and flip-flop memories (syn/size.tcl, syn/size.py). It fails if Yosys or OpenSTA fails or a report is missing, and its last line gives the worst and total negative slack and the failing endpoints |
| `make pnr` | Layout of every unit of atw_ptp with the OpenROAD-flow-scripts flow for IHP SG13G2 (syn/pnr.mk, syn/unit.sdc), `PNR_AT_ONCE` units at a time (default 1) on `JOBS` / `PNR_AT_ONCE` cores each: `atw_regs`, `atw_mon`, `atw_arith`, `atw_trace` and `atw_clk` at the default size, and `atw_servo`, `atw_io`, `atw_bmca`, `atw_sync`, `atw_pdelay` and `atw_port`, each over 40,000 cells at the default size, at the small size (2 ports, 1 domain, FIFO depth 8). Then scripts/pnr_report.py prints one row per unit: routed and unrouted nets, router violations, setup and hold slack at the slow and fast corners, cells, area, utilization and wall time. It fails when the flow of a unit stops, a report is missing or a unit has an unrouted net, a router violation or negative slack. `make pnr UNIT=<module>` lays out one unit (`SIZE=default`, `small` or `large`). Budgets, flow settings and results are in doc/layout.rst. Not part of CI |
| `make gate` | Gate-level simulation of the small build (2 ports, 1 domain, FIFO depth 8). Yosys synthesis with the OpenROAD-flow-scripts step for IHP SG13G2 and syn/config_small.mk, which reuses syn/config.mk with the three sizes in `VERILOG_TOP_PARAMS` and the SRAM macros of that size, into `$(BUILD)/gate/synth` (no layout). Then Icarus runs the netlist with the PDK cell models (`-gno-specify`) and the SRAM models of dv/models: dv/gate/tb_gate_reset.v holds reset for 8 cycles, and in a second run for 4, from unknown state while PHY RX and MAC TX of every port are inside a frame. It fails on any unknown bit of a control output (MAC RX and PHY TX valid, sof and eof, MAC TX ready, PREADY, PSLVERR, irq, periodic outputs and gate starts) after release, on a MAC RX beat of the frame open at power-up, on a wrong repeat of the next PHY RX frame, on any PHY TX beat, and on a MAC TX tail that is not taken and counted in HEADLESS_DROP. The same run without a reset must fail. Then Verilator builds tb_top at the size of `passthrough_small` on the netlist flattened onto the Liberty cell functions (dv/gate/flatten.tcl), without the bound checkers, and `passthrough` must pass (`GATE_TEST=<name>` runs another test). It fails if a step fails or a report is missing (scripts/run_gate.sh, doc/verification.rst, section Gate-level simulation). Not part of CI, because of its cost: 30 to 40 min of wall time and 2,100 to 2,300 s of CPU with JOBS=2 on a loaded machine (synthesis 10 min, the Verilator build 15 to 23 min) and up to 5.1 GB in one process, which would take the two-core CI run past its 90-minute aim |
| `make coverage` | Every build that dv/tests.list uses, again with Verilator `--coverage-line --coverage-user` into `$(BUILD)/coverage`, one run of the suite with a coverage file per run, `verilator_coverage --write` of them into `merged.dat`, then scripts/coverage_report.py: the lines and branches hit per rtl/ file and per unit against 90 %, and the count of every cover point. It fails when a run writes no coverage file, a test fails, a unit misses 90 % or a cover point is never hit, and the report is kept in `$(BUILD)/coverage/report.txt` |

The tools are Verilator 5.052, Icarus Verilog 13 (for `make gate`), slang, Yosys with read_slang, Verible, ccache,
SymbiYosys with yosys-abc, Yices and Bitwuzla, Rumur, tshark and Python 3 with
scapy, and OpenROAD-flow-scripts (`$FLOW_HOME`) with OpenSTA for `make synth`.
`.ci/run` installs the Debian packages, checks that the others are present and
runs the five targets of the test command one after the other, so every
target reports even after one fails. It takes `JOBS` from `nproc`, so
`taskset -c 0,1 bash .ci/run` runs two jobs at a time, prints the wall and CPU
time of each target, and closes with the count of passed and failed tests, in
which lint, elab, formal and mutants count as one each and the known issues as
skipped. `make model`, `make test-long`, `make regress`, `make formal-long`,
`make coverage`, `make synth`, `make pnr` and `make gate` are not part of CI.

All targets take `BUILD=<folder>` (default `build`) and `JOBS=<n>` (default
`nproc`). `make test` and `make test-long` also take `THREADS=<n>`, which
builds the top-level testbench with that many Verilator threads into
`$(BUILD)/obj/<build>_t<n>`, and `OPT_DESIGN=<level>`, the compiler level of
the design and checker objects (default that of the models, -O1). The test
sequences of tb_top are compiled at -O0, because they are half of its
generated code and little of its run time, and the Verilator runtime at -O2,
because its assertion control is called on every assertion evaluation.

`make test` builds every testbench from a copy of rtl/ in `$(BUILD)/src/rtl`
that holds every row of the mutant table, each off unless `+MUTANT=<id>`
selects it, so `make mutants` runs on the same binaries, and a mutant run
stops at its first error (`+STOP_ON_ERROR`). Lint, elab and synth read rtl/
itself. Each build it needs is compiled once into `$(BUILD)/obj/<build>`, all
in parallel, and each test starts as soon as its build is done, `JOBS` at a
time. Every build shares one ccache folder (`$(BUILD)/ccache`, or
`CCACHE_DIR` when set).

The default build of tb_top holds four instances in a line and every test.
The 2/1/8 and 8/4/64 builds hold one instance and only the tests that their
lines of dv/tests.list run, and `top:line8` holds eight instances for the
eight-hop chain of dv/tests_long.list (`make test TEST=chain_h8`), because
Verilator compiles the design once per instance. tb_top is built with
`--no-sched-zero-delay`, because its oscillator clocks come from computed
delays that are never zero, and it samples `s_mac_tx_ready` for the MAC TX
model before each rising edge. It starts each test from a process of its own,
because Verilator inlines every task into the process that calls it and a
single test process became one C++ function of 19.6 MB.

`make coverage` is not part of CI, because it builds and runs the whole
suite a second time, which roughly doubles the CPU of CI and does not fit the
90-minute two-core CI budget. It builds from rtl/ itself, without the mutant rows, so that every point
names a line of rtl/, and it adds the bound cover modules of
dv/checkers/atw_cover.sv to every build, so the checkers and the builds of
`make test` are unchanged. The `top:line8` build is left out,
because only the long tests use it. Expression and toggle coverage are not
collected.

The report counts a line of rtl/ as hit when a line or branch point on it
has a count, and a branch as hit when its branch point has a count, summed
over every build, size and instance. Lines that no build elaborates, such as
the code for a size that no test builds, are in neither count, and the
continuous assignments are not measured at all. The functions of
rtl/atw_time_fn.vh are reported as a unit of their own (shared). A region
can only leave the figures through a line of dv/coverage_exclude.list, which
gives the file, the line range (or `all` for a file without any coverage
point, or `point` and a cover point name) and the reason.

The cover points are named by group:

| Group | Points | Event |
| --- | --- | --- |
| `c_rx_reject_*`, `c_rx_drop_*` | 13 | Each counter of the ingress checks and of the descriptor drops, at its increment |
| `c_full_*` | 10 | Each atw_fifo use (event FIFO, pathTrace write buffer, TX pathTrace and body FIFOs), each descriptor class, the TX body memory with every slot used, and the record and software timestamp stores |
| `c_reset_*` | 74 | A core reset (a port reset for the TX builder, a domain reset for a servo domain) in each state of the peer delay calculator, sync sequencer, sync relay, servo engine, servo domain, timing I/O engine, divider, TX builder and engine front end, after the machine has run |
| `c_servo_*` | 9 | Each state transition of a servo domain |
| `c_event_*` | 5 | Two Pdelay responders to one request, a Sync accepted while the previous two-step Sync still waits for its Follow_Up, a port speed change with a frame open on PHY TX or RX, a one-step departure past a second boundary that the clock had not reached at `sof`, and a grandmaster frequency step while the servo is locked |
| `c_issue_*` | 3 | The multiplier request of the editor rate unit before, at and after the `sof` of its frame |

The BMCA and the peer delay sequencer have no state register, so they have no
reset points. The last two event points are immediate covers in the
onestep_rollover and freq_step tests, because the boundary and the
grandmaster oscillator are only known to the testbench.

## Results

Figures from `make test` on the default build (4 ports, 4 domains, FIFO depth
16), with the compressed timescale of the interface specification (Sync every
9766 cycles, oscillators within +/-100 ppm with a drift ramp), after lock.
Each figure is from one seed.

| Measurement | Target | Result | Make target |
| --- | --- | --- | --- |
| max\|TE\|, 2 hops, hop 1 / 2 | 15 / 30 ns | 0.34 / 0.88 ns over 50 Syncs | `make test TEST=chain SEED=3` |
| transit frames of every encapsulation, corrections off the model by more than one LSB, checksum or FCS wrong | 0 | 0 of 41 edited (128 sent), seed 53 | `make test TEST=tc_transit` |
| one-step grandmaster Syncs released within four cycles of a second boundary with wrong seconds or nanoseconds | 0 | 0 | `make test TEST=onestep_rollover` |
| max\|TE\|, 4 hops, hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 0.24 / 0.96 / 1.29 / 1.59 ns over 50 Syncs | `make test TEST=chain HOPS=4 SEED=3` |
| max\|TE\|, 8 hops, hop 1 to 8, 10 ns link-delay noise and MAC traffic on every hop | 15 to 120 ns | 8.39 / 11.02 / 13.22 / 14.53 / 15.94 / 17.07 / 21.85 / 21.77 ns over 200 Syncs, 230 relayed Follow_Ups per hop within one LSB, at least 960 MAC frames per port, seed 3 | `make test-long TEST=chain_h8` |
| max\|TE\|, 4 one-step hops, hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 0.79 / 1.48 / 1.92 / 2.61 ns over 100 Syncs, seed 51 | `make test-long TEST=onestep_chain` |
| max\|TE\|, 4 hops alternating one-step and two-step, hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 0.78 / 1.64 / 1.80 / 1.70 ns over 100 Syncs, seed 52 | `make test-long TEST=mixed_chain` |
| max\|TE\|, 4 hops, domains 0, 1, 20 and 21 from their own grandmasters, 10 ns link-delay noise and MAC traffic, worst domain at hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 9.42 / 14.20 / 17.28 / 20.41 ns over 1,000 Sync intervals, 4,139 relayed corrections per hop within one LSB, seed 31 (4,789 s of CPU) | `make test-long TEST=chain_4d` |
| max\|TE\| after acquiring a grandmaster at 1.7e9 s | 15 ns | 0.49 ns over 50 Syncs | `make test TEST=servo_acquire` |
| relayed corrections outside one LSB of the reference model | 0 | 0 of 80 per hop | `make test TEST=chain SEED=3` |
| one-step and transit edits different from the reference model (1,204 frames: 351 transit, 241 one-step, 131 grandmaster origin, with multiplier load and PHY TX stalls) | 0 | 0 | `make test TEST=edit` |
| one-step and transit edits different from the reference model with PHY TX ready of port 1 dropped at 0 % to 100 % (24,518 stalled beats, 48 relayed and 64 grandmaster one-step Syncs, 9 Pdelay_Resp, 102 transit edits) | 0 | 0 | `make test TEST=tx_backpressure` |
| responder t2 and t3 different from the PHY adapter's record of the same frame, Pdelay_Resp held 0 to 3 us behind MAC and transit frames and PHY TX stalls, one-step and two-step, 1 Gb/s and 100 Mb/s, every port | 0 | 0 of 192 t2 and 192 t3 (97 transit frames, 67 edited) | `make test TEST=pdelay_resp_timing` |
| mis-paired timestamps, two domains with equal sequenceIds | 0 | 0 | `make test TEST=two_domains` |
| mis-paired responder timestamps, repeated Pdelay_Req answered twice | 0 | 0 of 19 and 0 of 3 | `make test TEST=pdelay_repeat` |
| pathTrace TLVs wrong at 8 ports, seven masters relaying at once (DR-7) | 0 | 0 of 406, no TRACE_UNDERRUN | `make test TEST=trace_large` |
| timing I/O edges, event timestamps and gate starts off the model | 0 | 0 of 345 edges, 53 events, 138 gate starts | `make test TEST="io_out io_event gate"` |
| gate starts off the model at 8 ports, all eight gates | 0 | 0 of 276 | `make test TEST=gate_large` |
| storm: max\|TE\| within twice the clean figure, mis-paired timestamps, bad frames not counted | 2 x clean, 0, 0 | met with three seeds, over 300 clean and 300 storm Sync intervals each. Seed 9: hop 1 / 2 / 3 / 4 clean 0.89 / 1.91 / 1.82 / 2.31 ns, storm 1.16 / 1.68 / 2.23 / 2.07 ns, 0 mis-paired of 644 Pdelay_Resp and 641 Pdelay_Resp_Follow_Up. Seed 9001: clean 0.68 / 1.50 / 2.44 / 2.65, storm 0.91 / 1.90 / 2.22 / 3.47 ns. Seed 9002: clean 0.87 / 1.28 / 2.06 / 2.17, storm 0.71 / 1.25 / 2.02 / 2.57 ns. Seeds 9001 and 9002: 0 mis-paired of 642 and 639, every one of 92 counters equal to the injected counts | `make test-long TEST=storm SEED=9` (and `SEED=9001`, `SEED=9002`) |
| faulty bridge: flagged within / false alarms in 2,000 clean intervals | 16 intervals / 0 | 9.91 intervals (MON_DIFF 116 ns against a measured 115.84 ns) / 0, max\|TE\| 0.67 / 0.67 ns in domains 0 / 1, seed 21 | `make test-long TEST=liar` |
| software timestamp and event FIFO overflows counted wrong, entries out of order or off the model | 0 | 0 (depth 8: 3 and 5 dropped, 9 and 9 read; depth 64: 5 and 4 dropped, 65 and 65 read) | `make test TEST="fifo_full_small fifo_full_large"` |
| counters read in the first cycle after a core reset in mid-traffic and after a clearing write, increments landing in the cycle of the read and of the clear (DR-25) | 0 off the testbench's count | 0 of 282 reads after 3 core resets, reads swept 0 to 63 cycles after the frame's end, 96 bad frames each counted by reason, seed 242 | `make test TEST=counter_flush` |
| false receipt timeouts for a Sync ending within a few cycles of its deadline (DR-26) | 0 | 0: a Sync ending 8 cycles after the deadline counted none and one ending 16 cycles after counted one, seed 243 | `make test TEST=receipt_deadline` |
| one-step Syncs and Pdelay_Resps off the model with a PTP frame arriving in the cycle of their sof, at 4, 2 and 8 ports (DR-28) | 0 | 0, at least 30 Syncs per master port in the same cycle as an incoming frame, seed 244 | `make test TEST="same_cycle_sof same_cycle_sof_small same_cycle_sof_large"` |
| published meanLinkDelay and neighborRateRatio and the first relayed correction after core and port resets equal to the model's after-reset values (DR-24) | all | met: port resets 4 to 40 cycles after a Pdelay_Resp_Follow_Up and 16 and 17 resets in a row, and core resets 6 cycles after a Pdelay_Resp_Follow_Up and 30 cycles after a Follow_Up, 36 published exchanges and 16 first relayed Follow_Ups equal to the model, seed 241. The earlier failure was the testbench's APB master, which let one read return with another process's completion | `make test TEST=records_reset` |
| resets landing in every state of the peer delay calculator, sync sequencer, sync relay, servo engine, servo domain, timing I/O engine, divider, TX builder and engine front end, with the results after each equal to the models | all 77 reset landings | met: 30, 33 and 12 core resets, 6 port and 3 domain resets; 264 published exchanges and 70 first relayed Follow_Ups equal to the models, 234 I/O output starts accepted, every relock within 34 Sync intervals, counters balanced, seeds 251 to 254 | `make test TEST="reset_sweep_pdelay reset_sweep_sync reset_sweep_io reset_sweep_domain"` |
| Follow_Ups or Pdelay_Resp_Follow_Ups carrying the time of a frame cut by a port reset, two-step Syncs and Pdelay_Resps cut at 131 of 132 beat positions at both speeds | 0 | 0: no Follow_Up or Pdelay_Resp_Follow_Up for a cut frame in 160 cuts (1 beat position not reached), 326 Pdelay_Resp_Follow_Ups exact, 123 relayed Follow_Ups of port 1 equal to the relay model and no peer delay exchange of port 0 lost, seed 245 | `make test TEST=egress_commit` |
| gate-level netlist of the 2/1/8 build: control outputs known after reset from unknown state (Icarus), one top-level test (Verilator) | pass | pass on commit a05d441, the present RTL (later commits change documents only): 412,191 standard cells and 7.42 mm2 (410,871 and 7.40 mm2 on commit 5c4e93a, which also passed). After an 8-cycle and a 4-cycle reset with PHY TX ready high and PHY RX and MAC TX inside a frame, every control output was known in the 256 cycles after release, MAC RX showed nothing of the frame open at power-up and repeated the next frame (32 of 32 beats on each port), PHY TX stayed idle and each port took its 29-beat MAC TX tail and counted it in HEADLESS_DROP. The check without a reset failed as it must, and `passthrough` seed 1 passed on the netlist (Verilator build 1,376 s and 4.8 GB), in 78 min of wall time with JOBS=2 beside a `make synth`, a `.ci/run` and unit layouts | `make gate` |
| unit layouts: every net routed, no router violation, no negative setup or hold slack at the slow and fast corners at 80 MHz | all units | not met: `atw_regs` and `atw_mon` pass at the default size on the present RTL (worst setup / hold slack +0.538 / +0.216 ns and +0.333 / +0.165 ns), and `atw_arith` (+0.312 / +0.123 ns); the other units have not been laid out to the end on the present RTL, so `make pnr` fails (table and causes in doc/layout.rst, Results) | `make pnr UNIT=atw_regs`, `make pnr UNIT=atw_mon`, `make pnr UNIT=atw_arith` |
| mutants killed or proved equivalent | all | 173 of 175 rows killed and 2 (rows 1 and 26) proved equivalent by their SymbiYosys miters, none waived and none survived, in the CI runs of commits 4af9b7d, 5c4e93a and a05d441. Since the last table, row 128 (peer delay timeout halved), 755 (BMCA grandmaster change at the close of a sweep), 770 (window valid bits over a core reset), 709 to 715 (editor rate unit), 750 to 754 (shared BMCA datapath) and 780 to 785 (landing buffer and grants chosen a cycle ahead) were added; ids 8, 12, 22, 28 and 82 to 89 are unused | `make mutants` |
| synthesis at 80 MHz, slow corner, with 0.3 ns setup uncertainty: worst setup slack / cells / area | 0 ns or more / 650,000 cells and 90,000 flip-flops / none | cell budget not met after the second attempt: +0.695 ns on the 1 ns bound of `event_in` and +1.998 ns on the clock (0 of 85,515 endpoints failing, total negative slack 0 ns) / 704,804 standard cells, 54,804 (8.4 %) over the budget, with 75,100 flip-flops and 61 SRAM macros / 9.18 mm2 standard cells and 4.49 mm2 macros, on commit a05d441 (see known issues). On commit 5c4e93a: 704,043 cells with 74,707 flip-flops. Before the release-form storage: 889,301 cells with 88,908 flip-flops and 52 macros / 11.38 and 4.03 mm2. Before the SRAM stores: 1,179,942 cells with 147,551 flip-flops / 16.41 and 0.60 mm2 | `make synth` |
| unit proofs (arbiter, arithmetic engine, clocks, editor framing and frame length, FIFO, descriptor store, TX body memory, timestamp store, TSU two-step records, engine front end) passed, all unbounded | all | 25 of 25 tasks, 259 s of CPU with JOBS=4 in the CI run of commit 4af9b7d, and 25 of 25 in that of commit 5c4e93a; the descriptor store's data checks and the TX body memory at small sizes only | `make formal` |
| descriptor store at the product sizes, unbounded: slot properties, and data checks with words of 2 bits | all | 1 of 2 tasks: slots passed in 542 s of CPU; data undecided, its induction step unfinished after 15 minutes of wall time on a loaded machine (TIMEOUT, a known issue); not in CI | `make formal-long` |
| rtl/ lines and branches hit in every unit | 90 % / 90 % | not measured on the present RTL. On the RTL before the release-form changes, met in all 16 units from 65 of the 71 runs: 94.5 % to 100 % of lines and 92.6 % to 100 % of branches, 98.4 % and 97.3 % over all (per unit below). Missed in the shared functions of rtl/atw_time_fn.vh, 12 of 16 lines (see known issues) | `make coverage` |
| functional cover points hit (dv/checkers/atw_cover.sv and two test covers) | all | not met. Last full run, on the RTL before the release-form changes: 45 of 114, with every parser rejection, 3 of 5 descriptor drops, 8 of 10 full FIFOs and stores, 8 of 9 servo transitions, all 5 events, 12 of 74 reset landings and 1 of 3 editor request points. Since then the four `reset_sweep` lines reach all 77 reset landings and the ninth servo transition (a coverage build of those lines), two points are excluded as ruled out by the specification, and `make coverage` has not been rerun (see known issues) | `make coverage` |
| `make coverage` CPU and wall time, JOBS=2 on a shared machine | none | about 9,800 s of CPU (builds 3,201 s, the default testbench 1,362 s against 1,180 s without coverage, unit rebuild 600 s) in 2 h 5 min of wall time, for 65 of the 71 runs (see known issues). A run took about 20 % more CPU than without coverage (`relay_small` 80 s against 68 s) | `make coverage` |
| top-level runs that fail on seeds of their own (line seed x 1000 + *n*) | 0 | 287 runs of 46 lines, 6 failures, all `pdelay_resp_timing` before its transit-hold fix (seeds 93002, 93006, 93008, 93018, 93019 and 93020), and 0 of its 20 seeds after it. 11 lines on 20 seeds, 12 on 2 and 23 on 1, the ten lines above about 180 s of CPU not run (see known issues) | `make regress SEEDS=20`, `SEEDS=2` and `SEEDS=1`, each with `TEST` |
| CI wall time, 8 cores / 2 cores | 20 / 90 min | met on 2 cores for commit 4af9b7d, not shown for the present tree, and not met on 8. Two `.ci/run` of commit 4af9b7d (clean clones, empty HOME) ran side by side. Held to two cores of the eight-core machine with `taskset` and JOBS=2, one took 87 min 56 s and 10,196 s of CPU: lint 32 s, elab 18 s, formal 124 s, test 4,670 s (95 passed, 1 known), mutants 432 s (173 killed, 2 proved). The other, on four cores with JOBS=4, took 49 min 40 s and 10,561 s of CPU (test 2,597 s, mutants 240 s). A `.ci/run` of commit 5c4e93a (clean clone, empty HOME), held to four cores with JOBS=4 while `make synth` and `make gate` ran on the other four, took 55 min 39 s and 11,730 s of CPU: lint 29 s, elab 20 s, formal 142 s, test 2,849 s (100 passed, 1 known), mutants 299 s (173 killed, 2 proved). Its five new test lines took about 25 s of CPU, so most of the 1,169 s more CPU than the four-core run of 4af9b7d is the load of the other runs. A `.ci/run` of commit a05d441 (clean clone, empty HOME) with JOBS=6 on the eight-core machine, beside `make synth`, `make gate` and two unit layouts, took 53 min 52 s and 13,216 s of CPU: lint 31 s, elab 20 s, formal 144 s, test 2,708 s (100 passed, 1 known), mutants 329 s (173 killed, 2 proved). The two-core run of the present tree has not been timed and may pass the 90-minute aim (see known issues) | `.ci/run` |

Lines and branches hit per unit, from `make coverage` on the RTL before the
release-form changes (65 of the 71 runs of the suite, see known issues). The
files added since (records, counter store, shared datapaths) are not in it.

| Unit | Lines | Branches |
| --- | ---: | ---: |
| port RX | 99.2 % (623 of 628) | 95.4 % (124 of 130) |
| TSU | 99.7 % (293 of 294) | 100.0 % (88 of 88) |
| port TX | 97.1 % (571 of 588) | 95.9 % (117 of 122) |
| editor | 99.5 % (735 of 739) | 97.8 % (221 of 226) |
| clocks | 99.3 % (292 of 294) | 97.4 % (76 of 78) |
| peer delay | 97.9 % (890 of 909) | 96.2 % (152 of 158) |
| sync | 98.7 % (815 of 826) | 96.6 % (172 of 178) |
| BMCA | 98.1 % (835 of 851) | 97.7 % (170 of 174) |
| servo | 96.9 % (467 of 482) | 97.6 % (123 of 126) |
| monitor | 94.5 % (189 of 200) | 92.6 % (63 of 68) |
| timing I/O | 98.4 % (301 of 306) | 96.1 % (73 of 76) |
| arith | 100.0 % (96 of 96) | 100.0 % (44 of 44) |
| regs | 100.0 % (150 of 150) | 100.0 % (36 of 36) |
| trace | 100.0 % (159 of 159) | 100.0 % (48 of 48) |
| top | 100.0 % (60 of 60) | 100.0 % (18 of 18) |
| wrappers | 100.0 % (178 of 178) | 100.0 % (72 of 72) |
| shared (atw_time_fn.vh) | 75.0 % (12 of 16) | no branch point, missed |

The size of each unit after synthesis is given below, with the four ports
summed. Both pairs of columns come from syn/units.py on the mapped netlist of
`make synth`. Before is the RTL with the peer delay and sync records and the
peer delay, sync and BMCA counters in SRAM, one edge-time datapath in the
timing I/O, one step and slew unit in the clocks, one adder per TSU and the
registered register bus (754,078 cells). After is commit 5c4e93a, which adds
the smaller editor rate unit, the shared BMCA receipt, comparison and interval
datapath, the registers that cut the same-cycle paths between units, the
epoch flags of the descriptor stores (82 flip-flops per port) and the TSU
captures and sums that give every ingress `sof` its own MAC RX timestamp
(about 370 flip-flops per port).

| Unit | Cells, before | Flip-flops, before | Cells, after | Flip-flops, after | SRAM macros, after |
| --- | ---: | ---: | ---: | ---: | ---: |
| editor, 4 ports (`atw_edit`) | 111,794 | 7,912 | 91,881 | 7,584 | 0 |
| peer delay (`atw_pdelay`) | 77,094 | 6,200 | 79,197 | 6,669 | 5 |
| port RX, 4 ports (`atw_port_rx`) | 67,447 | 8,220 | 70,659 | 8,588 | 8 |
| sync engine (`atw_sync`) | 64,801 | 7,053 | 66,052 | 7,557 | 3 |
| port TX, 4 ports (`atw_port_tx`) | 65,495 | 6,864 | 64,942 | 6,948 | 8 |
| TSU, 4 ports (`atw_tsu`) | 58,624 | 7,916 | 65,911 | 9,396 | 24 |
| servo (`atw_servo`) | 56,797 | 6,821 | 56,964 | 6,810 | 0 |
| timing I/O (`atw_io`) | 55,996 | 6,211 | 55,322 | 6,206 | 0 |
| BMCA (`atw_bmca`) | 96,628 | 7,079 | 53,473 | 6,457 | 5 |
| clocks (`atw_clk`) | 36,568 | 3,928 | 36,802 | 3,932 | 0 |
| arithmetic engine (`atw_arith`) | 22,229 | 945 | 22,485 | 945 | 0 |
| pathTrace store (`atw_trace`) | 21,533 | 1,392 | 21,418 | 1,448 | 8 |
| monitor (`atw_mon`) | 13,614 | 1,271 | 13,463 | 1,283 | 0 |
| register bus (`atw_regs`) and top level | 5,458 | 864 | 5,474 | 884 | 0 |
| total | 754,078 | 72,676 | 704,043 | 74,707 | 61 |

On commit a05d441, which registers unit outputs and inputs for the unit
layouts, the total is 704,804 cells and 75,100 flip-flops. Its worst clock
path after synthesis runs from the registered unit address of the register
bus through 83 levels of logic into a port TX register, with +1.998 ns of
slack after the 0.3 ns setup uncertainty. The BMCA comparison, from a vector
SRAM macro into its comparison register, follows with +2.296 ns.

The largest stores still built of flip-flops in the present RTL, from the
list that syn/units.py prints, are these.

| Store | Flip-flops |
| --- | ---: |
| servo sample windows, five 110-bit and five 64-bit values per domain (`atw_servo_dom`) | 2,200 and 1,280 |
| port RX counters, 16 of 32 bits per port (`atw_port_rx`) | 2,048 |
| timing event FIFO, 16 x 103 (`atw_io`, below the 4,096-bit RAM threshold) | 1,648 |
| TSU RX domain captures, four per port (`atw_tsu_rx`) | 1,504 |
| parser message bodies (`atw_rx_parse`) | 1,344 |
| editor line, 288 bits per port (`atw_edit`) | 1,152 |
| TX builder trace FIFOs, 4 x 64 per port (`atw_tx_build`) | 1,024 |
| sync record working register (`atw_sync_store`) | 896 |

Every long test was run with `make test-long` on the RTL before the RAM
wrapper change for the pathTrace store, which changes the macros that the store
is built from but not what it returns. `chain_h8` ran with the noise and
traffic options of the chain test. The other rows come from the testbench
before those options, which moved the line setup of `chain_4d` into tasks
shared with `chain`. The first 38 lines of `chain_4d` output on the two
testbenches were compared and are equal.

CPU time per phase of `.ci/run`, in seconds, before and after the changes
for CI time. Before is one `make test` of the earlier tree with 4 jobs on a
loaded machine, where the builds of the 2/1/8 and 8/4/64 testbenches held
four instances and every test. After is the earlier two-core run of 82 min,
with the 2/1/8 and 8/4/64 builds at one instance and their own tests, the
shortened tests, the testbench sampling changes and the proofs in CI, while
the other cores ran long tests. The tree with 110 mutant rows is the two-core run of the earlier
results table of that tree, with 110 mutant rows and 25 proof tasks, while the other six
cores ran the six-core `.ci/run` for its first 21 minutes.

| Phase | Before | After | Tree with 110 mutant rows |
| --- | ---: | ---: | ---: |
| `make lint` | 37 | 36 | 25 |
| `make elab` | 23 | 26 | 16 |
| `make formal` | not in CI | 143 | 110 (25 tasks) |
| builds, default / 2/1/8 / 8/4/64 / units | 947 / 952 / 1,551 / 553 | 1,180 / 352 / 495 / 698 | 736 / 220 / 315 / 526 |
| tests | 6,611 (70 runs) | 5,883 (71 runs) | 4,497 (71 runs) |
| `make mutants` | not run | 408 (46 rows) | 313 (110 rows) |

Simulation rate in simulated time per CPU second, from the earlier and the
current default build run side by side on one pair of cores:
`passthrough` 106 and 116 us, `chain` (2 hops, 10 Syncs after lock) 47 and
56 us, and `chain HOPS=4` 24 and 27 us. Most of the gain is in the bound
checkers, which now sample registered copies of queue heads and narrow flags
instead of whole queues and buses of hundreds of bits, and in the mailbox
waits of the models, which now block on an event. The design objects
compiled at -O2 instead of -O1 took 1,432 s of CPU to build instead of about
1,050 s and ran `chain` (10 Syncs) in 101.5 s instead of 103.4 s, so the
build stays at -O1. A two-thread build (`THREADS=2`) ran `chain HOPS=4` in
483 s of wall time and 965 s of CPU against 360 s of CPU for one thread on
the same loaded cores, so no line uses threads. `storm` and `chain_4d` were
not measured with threads.

## Known issues

`make test` reports a test of `dv/known_issues.list` as KNOWN instead of failing.

- The peer delay model of the testbench closes an exchange only at the
  port's next Pdelay_Req and has no `PD_TIMEOUT`. An exchange that the design
  abandons at its timeout, as specified, is still completed by the model, and
  the two neighborRateRatio windows then differ by one exchange. `egress_commit`
  failed this way with the timeout at half an interval, and now sets it to
  seven eighths and checks that port 0 counts no `LOST` exchange. The default
  configuration of tb_top and `pdelay_select`, `two_responders`,
  `pdelay_outlier` and `two_domains` also set half an interval and do not
  check `LOST`, so an exchange answered that late there would show as a model
  mismatch, not as a design fault.

- `make coverage` figures come from 65 of the 71 runs of dv/tests.list.
  The target was started with JOBS=2 on a machine shared with other
  builds, where each job got about a third of a core, so after its builds
  and 18 runs it was stopped and the other runs were started with the same
  runner (`COVERAGE=1 LIST=<list> scripts/run_tests.sh`), shortest first.
  `holdover`, `chain`, `resets_large`, `servo_acquire_large`, `bmca_line` and
  `chain_h4` did not run, and the unit tests were run again after the cover
  modules were bound into the unit builds. The merge and the report are the
  commands of the target. The whole target has not been run in one go.
- `make coverage`: the shared unit (rtl/atw_time_fn.vh) reaches 75 % of its
  lines. The four lines missed are the clamps of `time_parts` for two
  timestamps more than 2,047 s apart, which no test produces. Every other
  unit meets 90 % of lines and branches.
- `make coverage` has not been run since the release-form changes, so its
  figures (lines, branches and 45 of 114 cover points) are of the earlier
  RTL. Since then:
  - the four `reset_sweep` lines land a reset in every one of the 77 states
    that the `c_reset_*` points name, by their own state monitor, and reach
    `c_servo_holdover_to_free` (counted by the cover modules in a coverage
    build of those four lines only);
  - `c_full_tx_store` and `c_rx_drop_trace` are excluded in
    dv/coverage_exclude.list, because the interface specification rules them
    out (at most 7 of the 8 TX body slots are in use, and the pathTrace store
    has a slot for every holder);
  - `c_rx_drop_announce` and `c_full_fifo_trace_wbuf` are still never hit: no
    test fills the announce class at 8 ports with Signaling frames at one
    beat per cycle, and the pathTrace write buffer never holds two writes;
  - `c_issue_at_sof` and `c_issue_before_sof`: the editor rate unit never
    issues its multiplier request at or before the `sof` of its frame, the
    case of `edit_rate_sof` above.
- The cover point `c_event_fu_after_next_sync` counts a Sync accepted while
  the previous two-step Sync still waits for its Follow_Up, not the arrival
  of the late Follow_Up itself.

- Clearing `PD_CFG.ENABLE` withdraws a waiting Pdelay_Req but not a
  Pdelay_Resp that was posted before the clear: it still leaves with its
  Pdelay_Resp_Follow_Up, as the interface specification states. After a core
  reset a Pdelay_Req that arrives before software clears `ENABLE` is
  therefore answered once `CLOCK_ID` is set. Withdrawing a response would
  need port TX to free its body slot, and no test covers this case.
- CI time. A `.ci/run` of commit 4af9b7d held to two cores of an
  eight-core machine took 87 min 56 s, 2 min inside the 90-minute aim. The
  present tree adds five short test lines (about 25 s of CPU) and has not
  been timed on two cores, so it may pass the aim, and nothing more can be
  added to CI without removing something. The 20-minute
  aim on eight cores has not been shown: the default testbench build and the
  longest runs set a floor of about 15 min, and a four-core run took
  49 min 40 s.
- The pathTrace store of each port has 7 + `NUM_DOMAINS` + 2 x
  `NUM_PORTS` slots (19 at 4 ports, 1,216 x 64), one for every holder,
  because the slot of a posted Announce request is held until the builder
  releases it. The RAM wrapper builds that depth from a 1024 x 64 and a
  256 x 64 macro, 455 um tall against 627 um for one 2048 x 64 macro, so
  64 rows per port stay unused. With the 19 slots the store grew from 8,524
  to 21,418 cells, most of it the slot ownership and allocation logic.
- `tx_body_hold` (seed 213) passes with the posted-request hold. Its bursts
  send one upstream Announce per slot of the store (19 at 4 ports, 200 cycles
  apart), so a missing hold would again hand the waiting request's slot to a
  new Announce. The burst is budgeted from its own frames (7,272 cycles for
  the second data set) and must arrive before the MAC frame ends, because a
  relayed Follow_Up, now posted only when its Sync has left, no longer fills
  the gap after that frame. In the recorded run three bursts were reached,
  waiting Announces sat through them four times, and all 99 Announces equal
  the model. Only seed 213 was run after that change, and a burst fits in
  about 15 to 20 % of the tries, so another seed can miss the case. The test
  accepts a two-step Follow_Up that consistently uses a later upstream pair,
  because the specification does not state which pair it must use. Its
  `RX_ANNOUNCE` balance makes no allowance for an Announce that meets a
  domain reset, which the specification drops uncounted.
- With the descriptor read time, a Pdelay flood at 1 Gb/s or an Announce flood on every port of an 8-port
  build can fill a class and drop descriptors, which are counted; four ports
  keep up with both.
- The two-step record and software timestamp stores use six 64x64 SRAM
  macros per port at every depth, four of them side by side for one 224-bit
  record. At the default depth of 16 they are a quarter full, and the macros
  take about as much area as the flip-flops they replaced. Folding a record
  into four words of one macro would trade that for a read of four cycles.
- The synthesis cell budget is missed after two attempts. `make synth` gives
  704,804 standard cells against 650,000, which is 54,804 (8.4 %) over, with
  75,100 flip-flops against 90,000 and +1.998 ns of setup slack on the clock
  (commit a05d441). The second
  attempt cut the editor rate unit (22,348 cells for four ports: one phase
  multiple, the run counted in 2^11 units, no product registers) and shared
  the BMCA receipt, comparison and interval logic (43,365 cells), and the
  registers that cut the same-cycle unit paths took about 4,000 back, and
  the epoch flags of the four descriptor stores about 4,700 more, and the
  TSU captures and sums that give every ingress `sof` its own MAC RX
  timestamp about 8,100 more, and the output and input registers for the
  unit layouts about 760 more. The
  editor rate unit stays in each port: on an untagged layer-2 Sync the
  correctionField reaches the edit stage 10 cycles after the `sof` leaves,
  and a multiply shared across ports would answer too late. The largest
  remaining flip-flop stores (servo sample windows, port RX counters, the
  event FIFO) are smaller than the SRAM macros that could hold them.
- The long tests other than `storm` have been run with one seed each. The
  eight-hop chain (`chain_h8`) ran over 200 Sync intervals after lock
  (2,601 s of CPU) and measures domain 0 only.
- `make regress SEEDS=20` has not been run on the whole list, which would
  take about 30 hours of CPU. It was run on 46 of the 56 top-level lines in
  parts (`make regress SEEDS=n TEST="..."`), on two jobs of a shared machine
  for about 2.5 hours, with these seeds:

  | Seeds (line seed x 1000 + *n*) | Lines |
  | --- | --- |
  | *n* = 1 to 20 | `passthrough`, `relay`, `corpus`, `io_out`, `io_event`, `pdelay_resp_timing`, `passthrough_small`, `fifo_full_small`, `fifo_brim_small`, `passthrough_large`, `fifo_full_large` |
  | *n* = 1 and 2 | `two_responders`, `pdelay_outlier`, `pdelay_select`, `gate`, `pdelay_flood`, `neighbour_restart`, `onestep_rollover`, `two_domains`, `desc_fill`, `resets`, `speed_change`, `bmca_rogue` |
  | *n* = 1 | `pdelay`, `servo_acquire`, `chain`, `asymmetry`, `pdelay_one_step`, `step_pending`, `announce_trace`, `mon`, `holdover`, `freq_step`, `fu_late`, `restart_mid_pair`, `pdelay_repeat`, `one_step_sync`, `tc_transit`, `tx_backpressure`, `bmca_external`, `service_flood`, `tx_body_hold`, `resets_small`, `trace_large`, `gate_large`, `fifo_brim_large` |

  The ten lines above about 180 s of CPU (`pdelay_large`, `desc_fill_large`,
  `relay_large`, `pdelay_small`, `servo_acquire_large`, `bmca_line`,
  `chain_h4`, `resets_large`, `servo_acquire_small` and `relay_small`) have
  not been swept. In the sweep, `pdelay_resp_timing` failed on seeds 93002,
  93006, 93008, 93018, 93019 and 93020, each with one hold bin of the
  transit-frame source empty. Its burst was planned with one frame length,
  while the frames are 64, 90 or 110 bytes long, so the burst ended up to 2 us
  away from the planned hold. The burst is now sized from its own frames, and
  the 20 seeds and seed 93 pass.
- `make formal`: the TX body memory and the descriptor store's data checks
  are proved only at small sizes set in place of rtl/atw_defs.vh. The
  descriptor store's slot properties are proved at the product sizes only by
  `make formal-long`, because that proof takes 542 s of CPU and CI has no room
  for it. Its data checks at the product sizes (task
  `atw_desc_store_product_data`, listed) did not finish the induction step in
  15 minutes of wall time on a machine with a load average of 12 to 24 on 8
  cores, and end in TIMEOUT. The FIFO's RAM variant is compared on bits
  0 and 1,024 only, and the editor compares frame lengths modulo 2^16 beats.
  `make formal` runs in CI.
- A two-step egress record now reaches its engine when the frame's `eof` has
  left PHY TX, so a relayed Follow_Up is posted only after its Sync has left.
  At 100 Mb/s a waiting MAC frame of the largest size (about 9,869 cycles)
  can then go between a Sync and its Follow_Up, which is longer than the
  Sync interval of the test timescale (9,766 cycles) that the downstream
  Follow_Up expiry uses. No test sends such a frame there, and the
  specification does not yet restate that figure.
- The editor rate unit adds the step of a cycle in which the residence run
  grew one cycle later, so it never takes a step back. Its multiplier request
  still never falls in the cycle of its frame's `sof` at a supported size, so
  the two cover points of that case are not hit (`edit_rate_sof`, listed; the
  reason is under edit in doc/verification.rst).
- `one_step_sync` and the `sync` unit test check the TX requests and bodies
  the sync engine posts, not the frames on the wire. A grandmaster one-step
  Sync posted without its body went out with a zeroed Follow_Up information
  TLV and was caught only by `tx_backpressure`; the port TX checker now
  asserts that only Pdelay_Req and a two-step Sync come without a body.
- `make synth` meets 80 MHz at the slow corner after synthesis only, with
  ideal clocks and no wire load, using the ABC area script with one ABC run
  per unit. Its worst clock path runs from a BMCA vector SRAM macro into the
  comparison register.
- Layout. `make pnr` fails. `atw_regs`, `atw_mon` and `atw_arith` pass on the present RTL at the
  default size. The other units have not been laid out to the end on it.
  `atw_trace` and `atw_servo` were stopped in detailed routing on it, after
  meeting setup in global routing. `atw_clk`, `atw_servo`, `atw_io`, `atw_bmca` and `atw_sync` were stopped in
  detailed routing on commit 07f1bf0 and their timing misses after global
  routing have been mended in the RTL since, `atw_pdelay` stopped in global
  routing with a heap underflow of the maze router (GRT-0183), and `atw_port`
  ended global routing with 186 overflows and misses setup after clock tree
  synthesis by up to 4.6 ns, mostly on SRAM read data that leaves the unit
  without a register (doc/layout.rst, Results). `atw_sync`, `atw_pdelay` and
  `atw_port` stay above 40,000 cells at the 2/1/8 size. The request clock of
  syn/pnr_request_clock.tcl has run only in the stopped `atw_servo` layout,
  whose hold repair left -0.062 ns on `mul_req_valid` after global routing. Each unit's
  clock tree has 1.1 to 1.6 ns of insertion delay, which is counted against
  every output budget and, through the hold repair of the 0.4 ns minimum input
  delay, against every input. The glue logic of the top level (the interrupt
  OR and the TX request and body decodes in atw_ptp) is not laid out on its
  own and takes its delay from the wire's share.
- Same-cycle paths across unit boundaries (DR-22) are cut, and
  scripts/pnr_paths.py finds none at the default size except the multiplier
  and divider request-to-grant paths of `atw_arith`, which are in the
  handshake budget classes. Each cut adds one cycle, stated in the interface
  specification. Only the units laid out below have been timed with their
  port budgets, and the tests at the 2/1/8 and 8/4/64 sizes that ran after
  the cuts are those of the CI run.
- The TSU of each port has one shared adder, and the egress sums go first.
  A PHY RX stream that starts a frame in every cycle (a run of one-beat
  frames, or of frames each cut by the next `sof`) asks for one MAC RX sum a
  cycle, so an egress frame in the run puts the sums behind, and from about
  8 such cycles on a sum misses its MAC RX load 5 cycles after its `sof`.
  Those frames then carry another frame's `m_mac_rx_ts`, and the TSU checker
  reports the late sum. The interface specification gives the limit (no
  frame start in four consecutive cycles), and the TSU drops the waiting
  sums once PHY RX has started no frame for 5 cycles. Only a bench of the
  TSU alone, not committed, drove such runs; no test of the project does.
- The include files (rtl/*.vh) are not checked by Verible, because it removes
  the column alignment of their `` `define `` values.
- No mutant row shifts a Sync or Announce receipt timeout by one cycle. The
  timeouts count cycles, and a deadline is checked by the timer service or
  the Announce scanner, which reach it after a varying number of cycles. The
  interface specification therefore gives the Announce timeout as a window
  (from `ANN_RECEIPT_TIMEOUT` to 41 cycles over it with 4 ports and 4
  domains) and no cycle for the Sync timeout, so a deadline one cycle off
  stays within what the specification allows, and a miter does not apply
  because the timing differs. The meanLinkDelay threshold of asCapable has
  row 127, killed by `pdelay`, which sets `PD_DELAY_THRESH` between and above
  its two links. A threshold off by one 2^-16 ns step has no row, since only
  a meanLinkDelay exactly on the threshold would show it.
- A register read returns one counter at its own access cycle. `RX_FRAMES`
  and `RX_PTP` count a frame in the same cycle, and the status printout read
  `RX_FRAMES` first, so a PTP frame ending between the two reads showed only
  in `RX_PTP` (124 against 125 after `chain_h8`). The printout now reads the
  port RX counters from the highest address down and fails unless
  `RX_FRAMES` >= `RX_PTP` >= `RX_GOOD` + errors, which every top-level test
  checks at its end on ports 0 and 1 of each instance. `chain_h8` was not run
  again.
