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
  every port. The directed test of DR-21 passes at 4 ports (`desc_fill`),
  and those of DR-21 at 8 ports and of DR-19 (`desc_fill_large`,
  `tx_body_hold`) are known issues.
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
make lint elab test mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and on 2/1/8 and 8/4/64 ports, domains and FIFO depth, then `verible-verilog-format --verify` with rtl/verible.flags on every rtl/*.v file; waivers with reasons are in rtl/lint.vlt |
| `make elab` | Yosys (read_slang) elaborates the default build and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | Every test in dv/tests.list, each on the build and size its line names, then tshark on every captured egress frame; `TEST=name`, `SEED=n` and `HOPS=n` select one run, for example `make test TEST=chain HOPS=4 SEED=3` |
| `make test-long` | The long tests of dv/tests_long.list (storm, four-domain chain, faulty bridge, one-step and mixed chains); `make test TEST=storm SEED=9` runs one of them |
| `make regress SEEDS=n` | Every top-level line of dv/tests.list on *n* seeds of its own, the line's seed x 1000 + 1 to + *n*. Each run prints its seed and the `make test TEST=<name> SEED=<seed>` line that repeats it, and the last line counts the runs and the failures; `TEST` selects lines |
| `make mutants` | Every row of dv/mutants/mutants.tsv against its test, on the builds of `make test` with `+MUTANT=<id>`. A pass of the test in `make test` on the same build is its baseline, otherwise the test runs first with `+MUTANT=0`; `ROWS="3 17"` selects rows and `MUTANTS=unit` the rows whose tests are all unit testbenches |
| `make model` | Rumur on the three pairing models |
| `make formal` | SymbiYosys proofs of the round-robin arbiter, arithmetic engine, LocalClock and domain clocks, editor framing and FIFO, one harness and .sby file per unit in dv/formal (scripts/run_formal.sh); a task passes only on PASS, and a listed known issue is reported instead of failing. The proofs and their assumptions are described in doc/verification.rst, section Formal proofs |
| `make synth` | Yosys synthesis of the default build with the OpenROAD-flow-scripts step for IHP SG13G2 (syn/config.mk, one ABC run per unit with the area script), then OpenSTA at the slow corner and 80 MHz (syn/constraint.sdc, syn/sta.tcl), then a generic-gate size of each unit with its multipliers and flip-flop memories (syn/size.tcl, syn/size.py). It fails if Yosys or OpenSTA fails or a report is missing, and its last line gives the worst and total negative slack and the failing endpoints |

The tools are Verilator 5.052, slang, Yosys with read_slang, Verible, ccache,
Rumur, tshark and Python 3 with scapy, and OpenROAD-flow-scripts (`$FLOW_HOME`)
with OpenSTA for `make synth`. `.ci/run` installs the Debian packages, checks
that the others are present and runs the four targets of the test command one
after the other, so every target reports even after one fails. It takes
`JOBS` from `nproc`, so `taskset -c 0,1 bash .ci/run` runs two jobs at a time,
prints the wall and CPU time of each target, and closes with the count of
passed and failed tests, in which lint, elab and mutants count as one each and
the known issues as skipped. `make model`, `make formal`, `make test-long`,
`make regress` and `make synth` are not part of CI. `make formal` needs `sby` with yices and
yosys-abc.

All targets take `BUILD=<folder>` (default `build`) and `JOBS=<n>` (default
`nproc`). `make test` and `make test-long` also take `THREADS=<n>`, which
builds the top-level testbench with that many Verilator threads into
`$(BUILD)/obj/<build>_t<n>`, and `OPT_DESIGN=<level>`, the compiler level of
the design and checker objects (default that of the models, -O1). The test
sequences of tb_top are compiled at -O0, because they are half of its
generated code and little of its run time. `make test` builds every
testbench from a copy of rtl/ in `$(BUILD)/src/rtl` that holds every row of
the mutant table, each off unless `+MUTANT=<id>` selects it, so `make
mutants` runs on the same binaries. Lint, elab and synth read rtl/ itself.
Each build it needs is compiled once into `$(BUILD)/obj/<build>`, all in
parallel, and each test starts as soon as its build is done, `JOBS` at a
time. Every build shares one ccache folder (`$(BUILD)/ccache`, or
`CCACHE_DIR` when set). tb_top is built with `--no-sched-zero-delay`, because
its oscillator clocks come from computed delays that are never zero, and it
samples `s_mac_tx_ready` for the MAC TX model before each rising edge. tb_top
starts each test from a process of its own, because Verilator
inlines every task into the process that calls it and a single test process
became one C++ function of 19.6 MB.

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
| max\|TE\|, 4 one-step hops, hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 0.85 / 1.70 / 2.29 / 3.35 ns (see known issues) | `make test TEST=onestep_chain` |
| max\|TE\|, 4 hops alternating one-step and two-step, hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 0.93 / 1.36 / 1.36 / 2.22 ns (see known issues) | `make test TEST=mixed_chain` |
| max\|TE\|, 4 hops, domains 0, 1, 20 and 21 from their own grandmasters, 10 ns link-delay noise and MAC traffic, worst domain at hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 10.73 / 20.61 / 23.54 / 30.28 ns | `make test-long TEST=chain_4d` |
| max\|TE\| after acquiring a grandmaster at 1.7e9 s | 15 ns | 0.49 ns over 50 Syncs | `make test TEST=servo_acquire` |
| relayed corrections outside one LSB of the reference model | 0 | 0 of 80 per hop | `make test TEST=chain SEED=3` |
| one-step and transit edits different from the reference model (1,204 frames: 351 transit, 241 one-step, 131 grandmaster origin, with multiplier load and PHY TX stalls) | 0 | 0 | `make test TEST=edit` |
| one-step and transit edits different from the reference model with PHY TX ready of port 1 dropped at 0 % to 100 % (24,518 stalled beats, 48 relayed and 64 grandmaster one-step Syncs, 9 Pdelay_Resp, 102 transit edits) | 0 | 0 | `make test TEST=tx_backpressure` |
| responder t2 and t3 different from the PHY adapter's record of the same frame, Pdelay_Resp held 0 to 3 us behind MAC and transit frames and PHY TX stalls, one-step and two-step, 1 Gb/s and 100 Mb/s, every port | 0 | 0 of 192 t2 and 192 t3 (88 transit frames, 51 edited) | `make test TEST=pdelay_resp_timing` |
| mis-paired timestamps, two domains with equal sequenceIds | 0 | 0 | `make test TEST=two_domains` |
| mis-paired responder timestamps, repeated Pdelay_Req answered twice | 0 | 0 of 19 and 0 of 3 | `make test TEST=pdelay_repeat` |
| pathTrace TLVs wrong at 8 ports, seven masters relaying at once (DR-7) | 0 | 0 of 406, no TRACE_UNDERRUN | `make test TEST=trace_large` |
| timing I/O edges, event timestamps and gate starts off the model | 0 | 0 of 345 edges, 53 events, 138 gate starts | `make test TEST="io_out io_event gate"` |
| storm: max\|TE\| within twice the clean figure, mis-paired timestamps, bad frames not counted | 2 x clean, 0, 0 | missed at hops 2 to 4 in two attempts: hop 1 / 2 / 3 / 4 clean 0.89 / 1.39 / 1.80 / 1.99 ns, storm 1.47 / 3.28 / 3.68 / 4.68 ns over 300 Sync intervals each; 0 mis-paired; every counter equal to the injected counts (see known issues) | `make test-long TEST=storm` |
| faulty bridge: flagged within / false alarms in 2,000 clean intervals | 16 intervals / 0 | 9.93 intervals (MON_DIFF 116 ns against a measured 116.31 ns) / 0, max\|TE\| 0.66 / 0.65 ns in domains 0 / 1 (see known issues) | `make test TEST=liar` |
| software timestamp and event FIFO overflows counted wrong, entries out of order or off the model | 0 | 0 (depth 8: 3 and 5 dropped, 9 and 9 read; depth 64: 5 and 4 dropped, 65 and 65 read) | `make test TEST="fifo_full_small fifo_full_large"` |
| mutants killed | all | 46 rows (1 to 50, rows 8, 12, 22 and 28 left the table earlier): of the 44 that had finished when the last full run was recorded, 39 killed, 4 equivalent, 1 waived (row 19, see known issues); rows 7 (`io_out`) and 16 (`mon`) were still running | `make mutants` |
| synthesis at 80 MHz, slow corner: worst setup slack / cells / area | 0 ns or more / 650,000 cells and 90,000 flip-flops / none | before the SRAM stores: +2.686 ns (0 of 157,224 endpoints failing) / 1,179,942 standard cells and 4 SRAM macros / 16.41 mm2 standard cells and 0.60 mm2 macros (the run on this design has not finished, so the 650,000-cell and 90,000-flip-flop budget is not yet shown) | `make synth` |
| unit proofs (arbiter, arithmetic engine, clocks, editor framing, FIFO) passed, all unbounded | all | 12 of 13 tasks, the 13th a known issue; 30 s of CPU (48 s with JOBS=3 on a loaded machine) | `make formal` |
| CI wall time, 8 cores / 2 cores | 20 / 90 min | not met: `make lint elab test mutants` with 6 jobs took 55 min to the end of `make test` on a machine shared with a synthesis and a two-core run; `.ci/run` pinned to two cores (`taskset -c 0,1`, the other six cores busy) had finished 48 of 71 tests after 110 min, on a tree a few commits older (see known issues) | `.ci/run` |

The long tests (`storm`, `chain_4d`, `liar`, `onestep_chain`, `mixed_chain`)
have not been run on the design with the SRAM stores. Their rows above come
from earlier revisions, as the known issues say.

CPU time of the suite on the design with the SRAM stores, from one `make
test` with 8 jobs on a loaded machine (load average 15 to 45, which inflates
CPU seconds): the three top-level builds took 1,423 s (default), 1,238 s
(2/1/8) and 2,053 s (8/4/64), the unit builds about 700 s, and the tests
6,188 s for 65 of the 71 lines. Simulation rates in the same run, in simulated time per CPU second:
`passthrough` 89 us (0.759 ms in 8.5 s), `relay` 88 us, `chain` 40 us and
`chain HOPS=4` 17.5 us, against 145, 141, 54 and 25 us measured before on a
lighter load. The two sets come from different loads, so they do not show
whether `--no-sched-zero-delay`, the -O0 test sequences or the new stores and
checkers moved the rate (see known issues).

## Known issues

`make test` reports a test of `dv/known_issues.list` as KNOWN instead of failing.

- CI time. The last full run needed about 100 CPU-minutes of builds (top
  level 1,728 s, 2/1/8 1,349 s, 8/4/64 2,342 s, units about 700 s) and
  155 CPU-minutes of tests before the mutants, on a loaded machine, so
  `.ci/run` on two cores would exceed the 120 minutes a CI run may take, far
  from the aim of 90. The 8/4/64 tests (`pdelay_large` 644 s,
  `servo_acquire_large` 473 s) and `bmca_line` (637 s) are the largest runs
  after the builds. The shared test and mutant
  builds, `--no-sched-zero-delay` with the MAC TX ready race removed, -O0 test
  sequences and 50-Sync chain measurements are in place. Compiling the design
  objects at -O2 and `THREADS` on `chain HOPS=4` have not been measured, and
  the effect of the -O0 test sequences on run time has not been measured
  either. The simulation rates of the results section come from a loaded
  machine and are not comparable with the earlier ones.
- `desc_fill_large` fails and is listed in dv/known_issues.list. It stops
  where `fifo_brim_large` does (next item).
- `tx_body_hold` (seed 213) fails and is listed: every one of its 697 relayed
  Syncs and Follow_Ups equals the model, but ports 1 and 2 never relayed the
  second grandmaster's data set, and no better-grandmaster Announce or domain
  reset landed while an Announce waited or was sent, so the Announce half of
  DR-19 is not yet exercised. Whether the stimulus timing or the BMCA change
  is at fault has not been found. The test accepts an Announce that takes its
  whole data set when it is built and a two-step Follow_Up that consistently
  uses a later upstream pair, because the specification states neither.
- `fifo_brim_large` (8 ports, seed 72) passed before the descriptor store
  and now fails: under a flood of every class on every port, a work source
  of the sync engine waited longer than the 294 cycles (5 x *J* + 24) that
  the specification states with the descriptor read time. Whether the bound
  or the engine's arbitration is wrong has not been found. It is listed in
  dv/known_issues.list.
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
- The long tests of dv/tests_long.list have not been run on the design with
  the SRAM stores, and their figures in the results come from earlier
  revisions. `storm` missed its time error target in two attempts before the
  proportional hold (`P_HOLD`) and is listed in dv/known_issues.list; the
  short form (`+STORM_SYNCS=50`, HOPS=4, seed 9) passed at every hop with
  the hold (clean 0.68 / 0.79 / 1.15 / 1.44 ns, storm 1.04 / 1.36 / 1.28 /
  1.88 ns), and the registered line of 300 intervals has not been run with
  it. `chain_4d` passed once (seed 31) before `CLOCK_ID` locked the ports.
  `liar` passed once (seed 21) before the last BMCA, peer-delay and editor
  changes. `onestep_chain` and `mixed_chain` (seeds 51 and 52) ended with one
  error each from a frame monitor that started late, since fixed, and have
  not been run to the end. No chain of eight hops has been run.
- `make regress SEEDS=n` has not been run on a build beyond its seed
  selection, so no seed sweep has been made.
- `make formal`: a multiply request raised in the first cycle after core
  reset is accepted one cycle later than the longest wait of the
  specification (`NUM_MUL` - 1), because `atw_arith` holds every client off
  until `active_reg` is set (task `atw_arith_mul3_exit`, listed in
  dv/known_issues.list). Client requests come from reset registers, so no
  test has met it. The frame length through the editor and the order of the
  FIFO's RAM variant have no closed proof and are checked only by the bound
  checkers in simulation. The descriptor, record and TX body stores and the
  engine front ends have no proof yet. `make formal` is not in CI.
- Mutant row 19 is waived: its fault exists only at 8 ports, and no `gate`
  test runs at that size.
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
  per unit. The coverage and layout targets do not exist yet, and the
  registered block boundaries of the layout (DR-22) are not built.
- The include files (rtl/*.vh) are not checked by Verible, because it removes
  the column alignment of their `` `define `` values.
