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
- Responder timestamps held behind MAC and transit frames and PHY TX stalls,
  checked against the PHY adapter's own record of each frame
  (`pdelay_resp_timing`).
- Core, port and domain resets with reset epochs (`resets`).
- APB4 register map with coherent multi-word reads, interrupts and counters
  (`regs`), and the C header `sw/atw_ptp_regs.h`.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, streams, timestamps, number formats, resets, protocol rules and the register map |
| doc/verification.rst | Testbench, reference model, tests and what they check |
| doc/models.rst | Model checking of the timestamp pairing rules |
| doc/design_review.rst | Review findings, fixes and the tests that cover them |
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
| `make mutants` | Every row of dv/mutants/mutants.tsv against its test, on the builds of `make test` with `+MUTANT=<id>`. A pass of the test in `make test` on the same build is its baseline, otherwise the test runs first with `+MUTANT=0`; `ROWS="3 17"` selects rows and `MUTANTS=unit` the rows whose tests are all unit testbenches |
| `make model` | Rumur on the three pairing models |
| `make formal` | SymbiYosys proofs of the round-robin arbiter, arithmetic engine, LocalClock and domain clocks, editor framing, FIFO (flop and RAM variants), descriptor store, TX body memory, timestamp store and engine front end, one harness and .sby file per unit in dv/formal (scripts/run_formal.sh); a task passes only on PASS, and a listed known issue is reported instead of failing. The proofs and their assumptions are described in doc/verification.rst, section Formal proofs |
| `make synth` | Yosys synthesis of the default build with the OpenROAD-flow-scripts step for IHP SG13G2 (syn/config.mk, one ABC run per unit with the area script), then OpenSTA at the slow corner and 80 MHz (syn/constraint.sdc, syn/sta.tcl), then a generic-gate size of each unit with its multipliers and flip-flop memories (syn/size.tcl, syn/size.py). It fails if Yosys or OpenSTA fails or a report is missing, and its last line gives the worst and total negative slack and the failing endpoints |

The tools are Verilator 5.052, slang, Yosys with read_slang, Verible, ccache,
SymbiYosys with yosys-abc, Yices and Bitwuzla, Rumur, tshark and Python 3 with
scapy, and OpenROAD-flow-scripts (`$FLOW_HOME`) with OpenSTA for `make synth`.
`.ci/run` installs the Debian packages, checks that the others are present and
runs the five targets of the test command one after the other, so every
target reports even after one fails. It takes `JOBS` from `nproc`, so
`taskset -c 0,1 bash .ci/run` runs two jobs at a time, prints the wall and CPU
time of each target, and closes with the count of passed and failed tests, in
which lint, elab, formal and mutants count as one each and the known issues as
skipped. `make model`, `make test-long`, `make regress` and `make synth` are
not part of CI.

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
| max\|TE\|, 8 hops, hop 1 to 8, without link-delay noise or MAC traffic | 15 to 120 ns | 0.24 / 1.00 / 1.45 / 1.55 / 1.39 / 1.97 / 2.46 / 3.24 ns over 50 Syncs, 82 relayed Follow_Ups per hop within one LSB, seed 3, on the tree before the pathTrace store change | `make test-long TEST=chain_h8` |
| max\|TE\|, 4 one-step hops, hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 0.79 / 1.48 / 1.92 / 2.61 ns over 100 Syncs, seed 51 | `make test-long TEST=onestep_chain` |
| max\|TE\|, 4 hops alternating one-step and two-step, hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 0.78 / 1.64 / 1.80 / 1.70 ns over 100 Syncs, seed 52 | `make test-long TEST=mixed_chain` |
| max\|TE\|, 4 hops, domains 0, 1, 20 and 21 from their own grandmasters, 10 ns link-delay noise and MAC traffic, worst domain at hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 10.73 / 20.61 / 23.54 / 30.28 ns | `make test-long TEST=chain_4d` |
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
| storm: max\|TE\| within twice the clean figure, mis-paired timestamps, bad frames not counted | 2 x clean, 0, 0 | met with seed 9: hop 1 / 2 / 3 / 4 clean 0.89 / 1.91 / 1.82 / 2.31 ns, storm 1.16 / 1.68 / 2.23 / 2.07 ns over 300 Sync intervals each; 0 mis-paired (644 Pdelay_Resp and 641 Pdelay_Resp_Follow_Up checked); every counter equal to the injected counts | `make test-long TEST=storm SEED=9` |
| faulty bridge: flagged within / false alarms in 2,000 clean intervals | 16 intervals / 0 | 9.91 intervals (MON_DIFF 116 ns against a measured 115.84 ns) / 0, max\|TE\| 0.67 / 0.67 ns in domains 0 / 1, seed 21 | `make test-long TEST=liar` |
| software timestamp and event FIFO overflows counted wrong, entries out of order or off the model | 0 | 0 (depth 8: 3 and 5 dropped, 9 and 9 read; depth 64: 5 and 4 dropped, 65 and 65 read) | `make test TEST="fifo_full_small fifo_full_large"` |
| top-level runs that fail on seeds of their own (line seed x 1000 + *n*) | 0 | 287 runs of 46 lines, 6 failures, all `pdelay_resp_timing` before its transit-hold fix (seeds 93002, 93006, 93008, 93018, 93019 and 93020), and 0 of its 20 seeds after it. 11 lines on 20 seeds, 12 on 2 and 23 on 1, the ten lines above about 180 s of CPU not run (see known issues) | `make regress SEEDS=20`, `SEEDS=2` and `SEEDS=1`, each with `TEST` |
| mutants killed | all | 42 of 46 rows killed and 4 equivalent, none waived (rows 1 to 50; rows 8, 12, 22 and 28 left the table earlier), in the two-cores `.ci/run` | `make mutants` |
| synthesis at 80 MHz, slow corner: worst setup slack / cells / area | 0 ns or more / 650,000 cells and 90,000 flip-flops / none | cell budget not met: +1.175 ns (0 of 98,418 endpoints failing, total negative slack 0 ns) / 875,032 standard cells, 225,032 over the budget, with 88,532 flip-flops and 48 SRAM macros / 11.26 mm2 standard cells and 3.21 mm2 macros (see known issues). Before the SRAM stores: +2.686 ns / 1,179,942 cells with 147,551 flip-flops / 16.41 and 0.60 mm2 | `make synth` |
| unit proofs (arbiter, arithmetic engine, clocks, editor framing, FIFO, descriptor store, TX body memory, timestamp store, engine front end) passed, all unbounded | all | 22 of 23 tasks, the 23rd a known issue; 156 s of CPU with JOBS=2; the descriptor store and TX body memory at small sizes only | `make formal` |
| CI wall time, 8 cores / 2 cores | 20 / 90 min | 2 cores met: 82 min 4 s and 9,310 s of CPU, pinned with `taskset -c 0,1` (JOBS=2). 8 cores not measured alone: on 6 cores (`taskset -c 2-7`, JOBS=6, the other two cores running two long tests) 30 min 17 s and 9,752 s of CPU, so the 20-minute aim is missed. Both from a clean clone with an empty HOME, 75 passed, 0 failed, 1 skipped (see known issues) | `.ci/run` |

The size of each unit after synthesis is given below, with the four ports
summed. Both pairs of columns come from syn/units.py on the mapped netlist of
`make synth`, which prints this table near its end. The first pair is the
design with the descriptor, record and TX body stores in SRAM, and the second
pair the same design with the BMCA priority vectors in SRAM as well, which is
the current RTL. The run before the SRAM stores was not broken down by unit.

| Unit | Cells, SRAM stores | Flip-flops, SRAM stores | Cells, vectors in SRAM | Flip-flops, vectors in SRAM | SRAM macros, vectors in SRAM |
| --- | ---: | ---: | ---: | ---: | ---: |
| editor, 4 ports (`atw_edit`) | 114,137 | 7,912 | 114,112 | 7,912 | 0 |
| peer delay (`atw_pdelay`) | 110,170 | 11,904 | 110,015 | 11,904 | 0 |
| BMCA (`atw_bmca`) | 123,247 | 11,172 | 102,308 | 7,619 | 4 |
| sync engine (`atw_sync`) | 87,668 | 11,337 | 87,668 | 11,337 | 0 |
| port RX, 4 ports (`atw_port_rx`) | 82,999 | 10,724 | 82,999 | 10,724 | 8 |
| TSU, 4 ports (`atw_tsu`) | 80,588 | 10,700 | 80,588 | 10,700 | 24 |
| timing I/O (`atw_io`) | 76,833 | 6,376 | 76,833 | 6,376 | 0 |
| port TX, 4 ports (`atw_port_tx`) | 65,152 | 6,856 | 65,135 | 6,856 | 8 |
| servo (`atw_servo`) | 57,002 | 6,688 | 56,836 | 6,688 | 0 |
| clocks (`atw_clk`) | 50,854 | 4,686 | 50,854 | 4,686 | 0 |
| arithmetic engine (`atw_arith`) | 22,022 | 946 | 22,022 | 946 | 0 |
| monitor (`atw_mon`) | 13,548 | 1,271 | 13,548 | 1,271 | 0 |
| pathTrace store (`atw_trace`) | 8,973 | 1,060 | 8,524 | 1,060 | 4 |
| top level and register bus | 3,590 | 453 | 3,590 | 453 | 0 |
| total | 896,783 | 92,085 | 875,032 | 88,532 | 48 |

The largest stores still built of flip-flops, in the current RTL, are these.

| Store | Flip-flops |
| --- | ---: |
| descriptor staging registers, 640 bits per port (`atw_desc_store`) | 2,560 |
| servo sample windows, five 110-bit and five 64-bit values per domain (`atw_servo_dom`) | 2,200 and 1,280 |
| port RX counters, 16 of 32 bits per port (`atw_port_rx`) | 2,048 |
| timing event FIFO, 16 x 103 (`atw_io`, below the 4,096-bit RAM threshold) | 1,648 |
| sync relay upstream timestamps, 16 x 94 (`atw_sync_relay`) | 1,504 |
| TSU RX domain captures, four per port (`atw_tsu_rx`) | 1,504 |
| peer delay selection entries (`atw_pdelay_select`) | 1,344 |
| parser message bodies (`atw_rx_parse`) | 1,344 |
| peer delay and sync counters, 40 of 32 bits each (`atw_pdelay_regs`, `atw_sync_regs`) | 1,280 and 1,280 |
| editor line, 288 bits per port (`atw_edit`) | 1,152 |
| BMCA counters (`atw_bmca_regs`) | 1,024 |
| TX builder trace FIFOs, 4 x 64 per port (`atw_tx_build`) | 1,024 |

Of the 88,532 flip-flops, 21,074 sit in arrays that Yosys infers as memories
and maps to flip-flops: the per-port and per-domain records of the peer delay
and sync engines (14,736), the FIFOs below the RAM threshold and the peer
delay and sync counters. About 6,700 flip-flops are 32-bit statistics
counters.

`onestep_chain`, `mixed_chain`, `liar` and `storm` were run with `make
test-long` on the landed design. `chain_4d` was stopped by the runner's
wall-clock limit, so its row comes from an earlier revision (see known
issues).

CPU time per phase of `.ci/run`, in seconds, before and after the changes
for CI time. Before is one `make test` of the earlier tree with 4 jobs on a
loaded machine, where the builds of the 2/1/8 and 8/4/64 testbenches held
four instances and every test. After is the two-core run of the results
table, with the 2/1/8 and 8/4/64 builds at one instance and their own tests,
the shortened tests, the testbench sampling changes and the proofs in CI.

| Phase | Before | After |
| --- | ---: | ---: |
| `make lint` | 37 | 36 |
| `make elab` | 23 | 26 |
| `make formal` | not in CI | 143 |
| builds, default / 2/1/8 / 8/4/64 / units | 947 / 952 / 1,551 / 553 | 1,180 / 352 / 495 / 698 |
| tests | 6,611 (70 runs) | 5,883 (71 runs) |
| `make mutants` | not run | 408 (46 rows) |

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

- CI time. `.ci/run` took 82 min on two cores, within the 90-minute aim
  but with little margin, and 30 min on six cores, so the 20-minute aim on
  eight is missed: the suite needs about 9,300 s of CPU, 19 min on eight
  cores with no idle core, and the default testbench build alone takes
  12 min on six cores because its compile competes with every other build.
  On two cores the builds take about a third of the time (2,725 s of CPU, the
  default testbench alone 1,180 s because it compiles four instances), and
  the longest runs are `desc_fill_large` (473 s), `pdelay_large` (about
  400 s), `bmca_line` (350 s) and `chain_h4` (323 s). The runner starts tests
  in list order as their builds finish, so dv/tests.list puts the longest
  first.
- The pathTrace store of each port now has 7 + `NUM_DOMAINS` + 2 x
  `NUM_PORTS` slots (19 at 4 ports, 1,216 x 64), one for every holder,
  because the slot of a posted Announce request is held until the builder
  releases it. The RAM wrapper maps that depth to one 2048 x 64 macro per port
  where a 512 x 64 macro served the old 8 slots, and `make synth` has not been
  run on it, so the synthesis figures above do not include it.
- `tx_body_hold` (seed 213) passes with the posted-request hold. Its bursts
  now send one upstream Announce per slot of the store (19 at 4 ports, 200
  cycles apart), so a missing hold would again hand the waiting request's slot
  to a new Announce. In the recorded run one burst round was reached (port 2),
  and all 66 Announces equal the model. The test accepts a two-step
  Follow_Up that consistently uses a later upstream pair, because the
  specification does not state which pair it must use.
- The descriptor store keeps a 640-bit staging register per port, which a
  write during the frame would remove. With the descriptor read time, a
  Pdelay flood at 1 Gb/s or an Announce flood on every port of an 8-port
  build can fill a class and drop descriptors, which are counted; four ports
  keep up with both.
- The two-step record and software timestamp stores use six 64x64 SRAM
  macros per port at every depth, four of them side by side for one 224-bit
  record. At the default depth of 16 they are a quarter full, and the macros
  take about as much area as the flip-flops they replaced. Folding a record
  into four words of one macro would trade that for a read of four cycles.
- The synthesis cell budget is missed. `make synth` gives 875,032 standard
  cells against 650,000, which is 225,032 (35 %) over, with 88,532
  flip-flops against 90,000 and +1.175 ns of setup slack. The four ports take
  342,834 of the cells (editor 114,112, RX 82,999, TSU 80,588, TX 65,135), and
  the BMCA, peer delay and sync engines another 299,991. About 86,000 cells
  are buffers that the ABC area script inserts for fanout. The reductions
  below have been worked out but not made. Their savings are estimates from
  the flip-flop counts and from the BMCA vectors, whose 3,344 flip-flops took
  about 20,900 cells.

  | Change | Estimated saving |
  | --- | --- |
  | Records of the peer delay and sync engines (14,736 flip-flops in the per-port and per-domain arrays of `atw_pdelay_init`, `atw_pdelay_resp`, `atw_pdelay_store`, `atw_pdelay_select`, `atw_sync_relay`, `atw_sync_slave` and `atw_sync_tx`) in one SRAM per engine, read one field per cycle | 50,000 cells, 14,700 flip-flops |
  | The 32-bit statistics counters in one two-port SRAM per register block, each with a pending count of a few bits that is added into the SRAM in turn | 25,000 cells, 5,500 flip-flops |
  | One timestamp adder per TSU shared by its five latency corrections (20 `atw_tsu_add` of about 1,900 cells each), because frames of a port are at least 31 cycles apart. The few cycles of added latency must still fit the one-step edit of the TX timestamp | 25,000 cells, 2,500 flip-flops |
  | Descriptor words written as the parser produces them, without the 640-bit staging register | 5,000 cells, 2,560 flip-flops |
  | The timing event FIFO (16 x 103) in SRAM, through a `FORCE_MACRO` parameter on `atw_fifo` | 6,000 cells, 1,650 flip-flops |

  Together they come to about 110,000 cells and leave about 765,000. The
  rest would have to come from the per-port datapaths, for example one editor
  rate unit (14,000 cells per port) shared by the ports, and no such change
  has been designed.
- `storm` passed on the landed design with seed 9 only, with the
  proportional hold (`P_HOLD`), and no other seed has been run. `chain_4d`
  (seed 31) ran into the one-hour wall-clock limit that `make test` then
  gave every run, at 400 of its 1,000 Sync intervals with max|TE| so far
  16.74 / 15.13 / 19.44 / 18.73 ns at hop 4 (limit 60 ns); `make test-long`
  now allows six hours (`TIMEOUT`). Its row comes from a run before
  `CLOCK_ID` locked the ports. The eight-hop chain (`chain_h8`) ran without
  link-delay noise and MAC traffic, on the tree before the pathTrace store
  change.
- `make regress` has been run on 46 of the 56 top-level lines, with fewer
  seeds than planned. The plan gave 20 seeds to every line of up to about
  60 s of CPU in CI and 2 to the lines of 60 to 180 s, on two jobs in about
  2.5 hours, but the machine was shared and each job got between a fifth and
  a half of a core. The seeds each line received are these:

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
- `make formal`: a multiply request raised in the first cycle after core
  reset is accepted one cycle later than the longest wait of the
  specification (`NUM_MUL` - 1), because `atw_arith` holds every client off
  until `active_reg` is set (task `atw_arith_mul3_exit`, listed in
  dv/known_issues.list). Client requests come from reset registers, so no
  test has met it. The frame length through the editor has no closed proof and is
  checked only by its bound checker in simulation. The descriptor store and
  the TX body memory are proved only at small sizes set in place of
  rtl/atw_defs.vh, because the descriptor store's induction at the product
  size did not finish a step in 10 minutes. The FIFO's RAM variant is compared on
  bits 0 and 1,024 only, and that the TSU pushes each two-step record with its own
  frame's handle is not proved (the timestamp store has no FCS or handle
  port). `make formal` is not in CI.
- The editor rate unit no longer takes a 12.5 ns step back when the
  multiplier request is issued in the same cycle as its frame's `sof`, and no
  test reaches that case at a supported size (`edit_rate_sof`, listed; the
  reason is under edit in doc/verification.rst). On a copy of rtl/ with a
  line one beat deeper the case was reached 121 times and every frame
  equalled the model.
- `one_step_sync` and the `sync` unit test check the TX requests and bodies
  the sync engine posts, not the frames on the wire. A grandmaster one-step
  Sync posted without its body went out with a zeroed Follow_Up information
  TLV and was caught only by `tx_backpressure`; the port TX checker now
  asserts that only Pdelay_Req and a two-step Sync come without a body.
- `make synth` meets 80 MHz at the slow corner after synthesis only, with
  ideal clocks and no wire load, using the ABC area script with one ABC run
  per unit. Its worst path runs through 89 cells from the register bus
  address (`reg_addr` of `atw_regs`) to `stale_drop_reg` of a port TX. The
  coverage and layout targets do not exist yet, and the registered block
  boundaries of the layout (DR-22) are not built.
- The include files (rtl/*.vh) are not checked by Verible, because it removes
  the column alignment of their `` `define `` values.
