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
- Two-step peer delay on CMLDS, initiator and responder, with neighborRateRatio,
  an outlier gate, lost-response and multiple-responder handling (`pdelay`,
  `two_responders`, `pdelay_outlier`).
- Two-step Sync relay and grandmaster origination, corrections within one LSB of
  the reference model, sequence rules and receipt timeout (`relay`,
  `neighbour_restart`, `two_domains`).
- Servo with step by the full offset, PI loop through the shared multiplier,
  median selector and outlier gate, and step epochs (`servo`,
  `servo_acquire`, `step_pending`).
- Announce qualification, external port configuration, data-set comparison and
  pathTrace relay through the per-port trace store (`bmca`, `trace`,
  `announce_trace`).
- Pdelay_Resp spacing and a bounded turn for waiting MAC frames (`pdelay_flood`).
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
make lint elab mutants test
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and on 2/1/8 and 8/4/64 ports, domains and FIFO depth; waivers with reasons are in rtl/lint.vlt |
| `make elab` | Yosys (read_slang) elaborates the default build and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | Every test in dv/tests.list; `TEST=name`, `SEED=n` and `HOPS=n` select one run, for example `make test TEST=chain HOPS=4 SEED=3` |
| `make model` | Rumur on the three pairing models (not part of CI) |
| `make mutants` | Deliberate one-line faults from dv/mutants/mutants.tsv, each in a copy of the tree, against its test |

The tools are Verilator 5.052, slang, Yosys with read_slang, Rumur, tshark and
Python 3 with scapy. `.ci/run` installs the Debian packages and checks that the
others are present.

## Results

Figures from `make test` on the default build (4 ports, 4 domains, FIFO depth
16), with the compressed timescale of the interface specification (Sync every
9766 cycles, oscillators within +/-100 ppm with a drift ramp), after lock.

| Measurement | Target | Result | Make target |
| --- | --- | --- | --- |
| max\|TE\|, 4 hops, hop 1 / 2 / 3 / 4 | 15 / 30 / 45 / 60 ns | 0.60 / 1.02 / 0.95 / 1.31 ns | `make test TEST=chain HOPS=4 SEED=3` |
| max\|TE\|, 2 hops, hop 1 / 2 | 15 / 30 ns | 0.54 / 1.12 ns | `make test TEST=chain SEED=3` |
| max\|TE\|, asymmetric links, hop 1 / 2 | 15 / 30 ns | 0.60 / 1.20 ns | `make test TEST=asymmetry` |
| max\|TE\| after acquiring a grandmaster at 1.7e9 s | 15 ns | 0.48 ns | `make test TEST=servo_acquire` |
| relayed corrections outside one LSB of the reference model | 0 | 0 of 132 per hop | `make test TEST=chain HOPS=4 SEED=3` |
| mis-paired timestamps, two domains with equal sequenceIds | 0 | 0 | `make test TEST=two_domains` |
| egress frames not decoded by tshark with good checksums and FCS | 0 | 0 of 5,908 (one earlier run) | `make test` (pcap_decode) |
| pairing models | no violation | none, three models | `make model` |
| enabled mutants killed | all | 6 of 6 | `make mutants` |

Each figure is from one seed. The storm and faulty-bridge targets are not
measured yet (see below). Timing at 80 MHz has not been measured: no synthesis
or layout target exists yet.

## Known issues

`make test` reports a test of `dv/known_issues.list` as KNOWN instead of failing.

- `speed_change` fails: after the switch to 100 Mb/s the link partner sees one
  exchange of the design's responder with a meanLinkDelay of 5.75 us on a 100 ns
  link. The cause, design or testbench wire model, is not found yet.
- One-step Sync and Pdelay_Resp are not built: one-step requests go out
  two-step, and the editor's multiplier port is tied off. The seconds rollover
  inside a one-step edit is therefore not tested.
- Transit transparent-clock residence is added unscaled, not multiplied by the
  rateRatio.
- The Pdelay measurements have an outlier gate but no windowed median or minimum
  selector.
- The storm test (`TEST=storm`) and the faulty-bridge test (`TEST=liar`) are not
  written, so the robustness and faulty-bridge targets are not measured.
- The monitor and the timing I/O (periodic outputs, gate starts, event inputs,
  1PPS) have no test. Their three mutant rows name `servo_acquire`, which does
  not exercise them, so they would survive.
- The top-level mutant rows (24 of 30) are not run in CI, because each needs a
  full build of the top-level testbench (about 10 minutes). Only the rows of
  the unit-tested `clk`, `servo` and `bmca` run (`dv/mutants/enabled_tests.list`).
- No top-level test yet for DR-4 (gate re-alignment), DR-7 at eight ports, DR-9
  (one-step responder), DR-12 (transit UDP checksum) and DR-13 (liar), nor for
  two model findings: a neighbour that restarts between a Sync and its
  Follow_Up, and a repeated Pdelay_Req.
- The invariant that no timestamp from a bad frame reaches a servo is checked
  only indirectly, through relay pairing and time error, because offset
  samples are not visible at the ports.
- The top level is tested with 4 ports and 4 domains only. The 2-port, 1-domain
  and 8-port sizes are linted but not simulated.
- The coverage, formal, synthesis and layout targets do not exist yet.
- The RTL has not been formatted with Verible.
