Top-level verification
======================

The top-level testbench places up to four ``atw_ptp`` instances in a line
between a grandmaster model and a link-partner model. Every instance runs on
its own clock, generated edge by edge from its own oscillator model, and the
simulator time is the true time against which every clock is measured. Port 0
of each instance faces the grandmaster side and port 1 faces the tail. Ports 2
and 3 are present with their links down.

::

   grandmaster -- link0 -- [inst0] -- link1 -- [inst1] -- ... -- link n -- partner
                          p0     p1          p0     p1                   

The testbench is module-based SystemVerilog with tasks and bus-functional
models. It is written from the interface specification and uses no internal
signal of the design. Expected values come from the reference model package
(``atw_ref_pkg``) and from models of the specification's peer delay and relay
arithmetic in the testbench itself.

Running the tests
-----------------

You run one test with the project Makefile, for example::

   make test TEST=chain HOPS=4 SEED=3

Each test ends with exactly one ``TEST PASSED`` line, or with ``TEST FAILED``
and the reason. The plusargs are ``+TEST=<name>``, ``+SEED=<n>``,
``+HOPS=<n>`` (1 to 4 instances) and ``+PCAP_DIR=<folder>``. Runs start from a
random initial state (``+verilator+rand+reset+2``) with assertions on, and
every test has its own cycle watchdog.

Environment
-----------

============================ =================================================
Component                    Job
============================ =================================================
Oscillator (``atw_osc``)     Frequency offset in ppm, linear drift in ppm/s,
                             ``set_freq_ppm`` at any time; gives the local
                             time at any true time and the next clock period
Link (``atw_link``)          Two wires with mean delay, asymmetry
                             (downstream delay is mean + asymmetry), delay
                             noise (``set_pdv``), speed and link state
Grandmaster (``atw_gm``)     Two-step Sync and Follow_Up with the Follow_Up
                             information TLV, optional one-step Sync,
                             Announce, peer delay responder (two-step or
                             one-step) and initiator; time base settable
                             (``set_timescale``)
Link partner                 Peer delay responder and initiator at the tail;
(``atw_partner``)            counts what the line relays
PHY adapter                  RX: starts a frame in the first cycle at or after
                             its arrival and gives the phase of the arrival
                             within that cycle; TX: paces ``ready`` at 1 Gb/s
                             or 100 Mb/s, draws the departure inside the
                             accepted ``sof`` cycle and returns its phase two
                             cycles later
MAC model                    Sends contiguous MAC TX frames paced only by
                             ``ready``; checks MAC RX against PHY RX and the
                             ingress timestamp sideband
APB master                   ``apb_write`` and ``apb_read`` tasks, checks the
                             three access cycles; register names from
                             ``atw_regs_pkg`` (``DOM_CFG(d)``, ``NRR(p)`` and
                             so on)
============================ =================================================

Every model has fault injection through ``inject(kind, n)``, which applies to
the next *n* frames it sends:

================== ===========================================================
Kind               Effect
================== ===========================================================
FAULT_TRUNCATE     Frame cut inside the PTP message, with a good FCS
FAULT_FCS          FCS corrupted
FAULT_DUPLICATE    Frame sent twice, 2 us apart
FAULT_DELAY_SYNC   Sync held on the wire for ``sync_delay_ns``
FAULT_DROP         Frame not sent
FAULT_REORDER      Frame sent after the next one
FAULT_ROGUE_STEPS  Announce with stepsRemoved 255
FAULT_SECOND_RESP  A second Pdelay_Resp from another clockIdentity
FAULT_FU_LATE      Follow_Up sent after the next Sync
FAULT_RESP_LATE    Pdelay_Resp delayed by ``late_ns``
================== ===========================================================

A constant time offset (the liar of the faulty-bridge case) is set with
``set_liar(ns)`` and is added to the correctionField of every Sync
information the model sends.

Every egress frame of every instance and port is written to
``<PCAP_DIR>/inst<i>_port<p>.pcap`` (nanosecond timestamps, FCS included) for
the tshark check.

Checks
------

The checks below run in every test. A check that finds nothing to compare
still counts its comparisons, and the tests fail when a count they need stays
at zero.

======================== =====================================================
Check                    Rule
======================== =====================================================
MAC RX                   Every MAC RX beat equals the PHY RX beat of 6 cycles
                         earlier, idle cycles included
Ingress timestamp        ``m_mac_rx_ts`` = LocalClock of the ``sof`` cycle -
                         ``RX_LAT`` - phase x 0.78125 ns, exactly. The
                         LocalClock model is (cycle - *z*) x 12.5 ns, where
                         *z* is taken from the first frame and must lie
                         within 8 cycles of the reset release
PHY TX                   No idle cycle inside a frame, no beat outside one,
                         MAC frames unchanged and in order (or cut with
                         ``err`` by a port reset)
Correction (relay)       Every relayed Follow_Up correctionField equals the
                         specification's relay formula within one LSB
                         (2^-16 ns), computed from the exact ingress and
                         egress timestamps and from the modelled peer delay
                         results of the slave port (any of the last three);
                         cumulativeScaledRateOffset equal to the model
Domain time              Every cycle, each domain's ``tod_*`` grows unless
                         ``tod_epoch`` changes; an epoch change beyond the
                         steps a test allows fails
Bad frames               A relayed Follow_Up must come from a Sync and
                         Follow_Up pair that the model accepted; pairs
                         built from frames the models sent bad are never
                         accepted. After lock, time error stays within the
                         test's limit while bad frames arrive
Time error               Domain 0 time of each instance minus the
                         grandmaster's time at the start of the same cycle,
                         every 16 cycles; max\|TE\| printed per hop
Responder                The link partner and grandmaster compute
                         meanLinkDelay from the design's responses and
                         compare it with the true link delay (2.5 ns)
======================== =====================================================

Tests
-----

=============== ============================================================ ===========================================
Test            Stimulus                                                     Pass criterion
=============== ============================================================ ===========================================
passthrough     Random frames on PHY RX and MAC TX of ports 0 and 1, first   No check fails, at least 10 ingress
                at 1 Gb/s, then at 100 Mb/s                                  timestamps and 40 MAC frames per port
pdelay          Grandmaster at +100 ppm on port 0 (120 ns), partner at       ``MEAN_LINK_DELAY`` and ``NRR`` of both
                -100 ppm on port 1 (350 ns), both initiating                 ports equal the model within one LSB,
                                                                             asCapable set, responder checks pass
relay           Two-step relay port 0 to port 1, then duplicates,            At least 20 relayed Follow_Ups checked,
                Follow_Ups after the next Sync, FCS errors and truncation    none fails
servo_acquire   Grandmaster near 1.7e9 s, instance from reset                max\|TE\| at most 15 ns over 100 Syncs
                                                                             after 300 Syncs of acquisition, no step
                                                                             after lock
chain           ``HOPS`` instances, every oscillator within +/-100 ppm       max\|TE\| at hop *n* at most *n* x 15 ns
                with a drift ramp                                            over 200 Syncs after 400 Syncs
resets          Core reset, ``PORT_RESET`` inside a PHY TX frame, link       No check fails, the cut frame ends with
                down, ``DOM_RESET``, each in mid-traffic, followed by an     ``eof`` and ``err``, every access after a
                APB access and traffic at once                               reset completes normally
speed_change    Port 1 to 100 Mb/s and back while MAC frames and the relay   No check fails, at least 10 relayed
                run                                                          Follow_Ups checked
corpus          Every frame of the ingress corpus into port 0, one at a      Every RX counter moves by exactly the
                time, then the whole corpus back to back at 1 Gb/s and at    label's amount, replays move them by the
                100 Mb/s                                                     corpus totals, RX_PTP = RX_GOOD + errors
=============== ============================================================ ===========================================

The chain test simulates 600 Sync intervals, about 73 ms.

Timescale
---------

The tests use the compressed intervals given in the interface specification
("Test timescale"). The oscillator of every instance, the grandmaster and the
link partner starts at a random offset within +/-90 ppm and drifts at up to
+/-100 ppm/s, so no clock leaves +/-100 ppm within the 73 ms of a chain run.

Reference model, corpus and captures
------------------------------------

The reference model is the package ``atw_ref_pkg`` (dv/ref/atw_ref_pkg.sv),
written from the interface specification alone. It builds every message that
the design and the models send, in layer-2 form (untagged, one or two VLAN
tags) and over UDP in IPv4 and IPv6, with the IP and UDP checksums and the
FCS, and parses frames back into their fields. It also holds the timestamp
rule, the clock-format arithmetic, the peer delay and sync formulas of the
specification, the ingress check order and a double-precision model of the
servo loop. Where the specification gives no rounding, a result is rounded
toward minus infinity once, at the end of its formula. A comment block at the
top of the package lists its types and functions.

The ``refmodel`` unit test checks the package against facts that do not come
from it: the CRC-32 check value and the 802.3 residue, an IPv4 header checksum
worked by hand, build and parse round trips of every message in every
encapsulation, clock-format identities, a timestamp and a peer delay exchange
worked in double precision, and a closed servo loop whose frequency adjust
must cancel a 100 ppm error. It also runs the capture check on good and on
damaged captures.

The ingress corpus (dv/tests/cases/corpus.hex) is written by
dv/scripts/gen_corpus.py with scapy. Each frame is labelled with the counter it
must move, which follows from how the frame was built: a flipped FCS, a cut
header, a wrong versionPTP, a reserved byte set and so on. The corpus holds good
messages of every type in every encapsulation, frames that are not PTP, frames
for each of the eight checks and frames that fail two checks at once to fix
their order. The labels must also agree with the ingress check model of
``atw_ref_pkg``, in the ``corpus`` test and in the ``refmodel`` unit test. If
you change the generator, run it and commit the corpus with it. The
``refmodel`` test fails while the committed corpus differs from the
generator's output.

After the whole suite, dv/scripts/pcap_check.sh decodes every capture under
build/pcap with tshark, with FCS, IPv4 and UDP checksum validation turned on.
It fails when there is no capture or no frame at all, when a frame is not
decoded as PTP, when tshark reports it malformed or with an expert error, when
a decoded header or body field differs from the bytes of the frame, or when
the FCS, an IPv4 header checksum or a UDP checksum is not good. A UDP checksum
of zero is accepted over IPv4 only. Captures should therefore hold only PTP
frames that ended without ``err`` (``atw_pcap::write_ptp``).

Not covered yet
---------------

- One-step Sync relay and one-step egress editing, transparent-clock editing of
  UDP transit frames, and the seconds rollover inside a one-step edit.
- More than one domain, the faulty-bridge (liar) and storm tests, the BMCA
  data-set comparison (not built), pathTrace relaying, gate and periodic
  outputs, event inputs and 1PPS.
- A restarted neighbour and a delayed Pdelay_Resp (the models can produce
  both, no test uses them yet), a step while a two-step Sync is pending, two
  Pdelay responders in several orders, and asymmetry on every link.
- The servo is not compared with the double-precision loop model
  (``atw_servo_model``) at the top level. The
  offset samples are not visible at the ports, so the bad-frame check relies
  on the relay pairing and on the time error.
- Port count other than 4 and domain count other than 4 at the top level.
