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

See the known-issues list below for what is not built or not passing yet.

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
make lint elab test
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

## Known issues
