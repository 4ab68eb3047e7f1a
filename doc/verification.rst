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
signal of the design. Every expected peer delay and relay value comes from
the reference model package (``atw_ref_pkg``). The testbench itself only keeps
the LocalClock model that gives the timestamps.

Running the tests
-----------------

You run one test with the project Makefile, for example::

   make test TEST=chain HOPS=4 SEED=3

Each test ends with exactly one ``TEST PASSED`` line, or with ``TEST FAILED``
and the reason. The plusargs are ``+TEST=<name>``, ``+SEED=<n>``,
``+HOPS=<n>`` (1 to 4 instances) and ``+PCAP_DIR=<folder>``. Runs start from a
random initial state (``+verilator+rand+reset+2``) with assertions on, and
every test has its own cycle watchdog. With ``+PD_TRACE`` the testbench prints
t1 to t4 of every peer delay exchange it models, with the model's
meanLinkDelay, ratio and *k*.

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

======================= ======================================================
Kind                    Effect
======================= ======================================================
FAULT_TRUNCATE          Frame cut inside the PTP message, with a good FCS
FAULT_FCS               FCS corrupted
FAULT_DUPLICATE         Frame sent twice, 2 us apart
FAULT_DELAY_SYNC        Sync held on the wire for ``sync_delay_ns``
FAULT_DROP              Frame not sent
FAULT_REORDER           Frame sent after the next one
FAULT_ROGUE_STEPS       Announce with stepsRemoved 255
FAULT_SECOND_RESPONDER  A second Pdelay_Resp from another clockIdentity
FAULT_FU_LATE           Follow_Up sent after the next Sync
FAULT_RESP_LATE         Pdelay_Resp delayed by ``late_ns``
======================= ======================================================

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
Peer delay               Each completed exchange of a DUT initiator port is
                         passed to ``atw_pd_port``. The published
                         ``MEAN_LINK_DELAY`` must be within one LSB (2^-16 ns)
                         of one of the model's last three results, and ``NRR``
                         within one epsilon step. A port has one open
                         exchange, which its next Pdelay_Req abandons, and a
                         core or port reset clears the model of the port
Correction (relay)       Every relayed Follow_Up correctionField equals
                         ``atw_relay_corr_spec`` within one LSB (2^-16 ns),
                         with the slave port's peer delay results from
                         ``atw_pd_port`` (any of the last three);
                         cumulativeScaledRateOffset equal to
                         ``atw_rate_ratio``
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
servo_acquire   Grandmaster near 1.7e9 s, instance from reset                Servo locked within 300 Syncs, then
                                                                             max\|TE\| at most 15 ns over 100 Syncs
                                                                             and no step
chain           ``HOPS`` instances, every oscillator within +/-100 ppm       Every servo locked within 300 Syncs,
                with a drift ramp                                            then max\|TE\| at hop *n* at most *n* x
                                                                             15 ns over 100 Syncs
resets          Core reset, ``PORT_RESET`` inside a PHY TX frame, link       No check fails, the cut frame ends with
                down, ``DOM_RESET``, each in mid-traffic, followed by an     ``eof`` and ``err``, every access after a
                APB access and traffic at once                               reset completes normally
speed_change    Port 1 to 100 Mb/s and back while MAC frames and the relay   No check fails, at least 10 relayed
                run                                                          Follow_Ups checked
corpus          Every frame of the ingress corpus into port 0, one at a      Every RX counter moves by exactly the
                time, then the whole corpus back to back at 1 Gb/s and at    label's amount, replays move them by the
                100 Mb/s                                                     corpus totals, RX_PTP = RX_GOOD + errors
=============== ============================================================ ===========================================

The servo state is polled over APB every 10 Sync intervals, so a test stops
waiting as soon as every servo is locked. Time error is measured from 20 Sync
intervals after lock. A chain run therefore simulates at most 420 Sync
intervals (51 ms), and fails early when a servo does not lock.

Timescale
---------

The tests use the compressed intervals given in the interface specification
("Test timescale"). The oscillator of every instance, the grandmaster and the
link partner starts at a random offset within +/-90 ppm and drifts at up to
+/-100 ppm/s, so no clock leaves +/-100 ppm within a chain run.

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

The scoreboards give the model the times the design used. t1, t4 and the Sync
ingress and egress times are formed with the timestamp rule from the ``sof``
cycle and phase of the PHY adapter models (the ingress check holds
``m_mac_rx_ts`` to the same rule), and t2, t3, the correctionFields and
cumulativeScaledRateOffset are taken from the received frames. Because the
interface specification fixes every floor, the only allowance is one LSB
(2^-16 ns, ``TOLERANCE_LSB``) on a correction or delay.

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

Review-case tests
-----------------

These tests work the failing cases of the "Design review" document through the
whole instance. Each one is in its own file, dv/tests/<name>_test.sv,
and runs with ``make test TEST=<name>``. A check that watches PHY TX reads the
frame, its ``sof`` cycle, the returned phase and the true departure time from
the PHY adapter model, so an egress time is compared with both the timestamp
rule and the true departure.

two_domains (DR-10)
~~~~~~~~~~~~~~~~~~~

The instance is grandmaster of domains 0 and 1, which are enabled in
back-to-back writes so their Syncs leave port 1 in pairs with equal
sequenceIds. Domain 1 is loaded near the PTP epoch, so a swap between the
domains moves a time by years. The link partner sends each Pdelay_Req with the
sequenceId of the instance's next own Pdelay_Req, from 2 us before to 2 us
after it, with a peer delay interval of 20,000 cycles. Every Follow_Up must carry
its own Sync's domain egress time, and every Pdelay_Resp_Follow_Up its own
Pdelay_Resp's LocalClock egress time, within 2^-16 ns of the rule and within
one phase step of the true departure. Every Pdelay_Resp must carry the
``m_mac_rx_ts`` timestamp of the request it answers, and port 1 must publish a
meanLinkDelay within 2 ns of the true link. The test needs at least 30 Follow_Ups per
domain, 15 Pdelay_Resp_Follow_Ups, 20 equal-sequenceId Sync pairs and 10
Pdelay_Req and Pdelay_Resp pairs, and no mis-paired time.

neighbour_restart (DR-14)
~~~~~~~~~~~~~~~~~~~~~~~~~

The grandmaster's Sync counter starts at 20,000 and, after 60 intervals, is
restarted at 0 right after a Follow_Up, without a link drop. ``LAST_SEQ`` is
polled every 2 us. The new counter must show within the sync receipt timeout
plus two intervals of the restart. In the next 20 intervals at least 15 servo
samples must be counted and 15 relayed Follow_Ups must reach the partner.

two_responders (DR-5)
~~~~~~~~~~~~~~~~~~~~~

A scripted responder answers port 0 as responder A and, in chosen exchanges,
also as responder B (same clock, another sourcePortIdentity, another
turnaround). The orders Resp_A Resp_B FU_B FU_A, Resp_A FU_A Resp_B FU_B and
Resp_B Resp_A FU_A FU_B are each played twice, with single-responder exchanges
between them. Requests sent before the test's register writes are left
unanswered, so the model and the design start from the same exchange.
``PD_GATE`` is 0 so the gate cannot hide a mixed exchange, and
``MULTI_RESP_LIMIT`` is 255 so the port is never blocked. After each exchange,
``MEAN_LINK_DELAY`` and ``NRR`` must equal the testbench's peer delay model
within one LSB, the delay must be within 2 ns of the true link and the ratio
within 25 ppm of the true oscillator ratio. ``MULTI_RESP`` must count exactly
one event per two-responder exchange.

pdelay_outlier (DR-15)
~~~~~~~~~~~~~~~~~~~~~~

After eight clean exchanges on port 0, one Pdelay_Resp is delayed by 1 us on
the wire, twice, with four clean exchanges after each. ``OUTLIER`` must count
one for each delayed response, and ``MEAN_LINK_DELAY`` must stay within 2 ns of
the true link delay and equal the model.

asymmetry (DR-11, DR-16)
~~~~~~~~~~~~~~~~~~~~~~~~

This is the chain test with a different true asymmetry on every link (35, -20
and 25 ns for two hops) and the matching ``ASYMMETRY`` on both ends of each
link. Every relayed correction must be within one LSB of the relay model, at
least 50 are checked per hop, and max\|TE\| at hop *n* must stay within
*n* x 15 ns over 100 Syncs.

pdelay_flood (DR-17)
~~~~~~~~~~~~~~~~~~~~

With ``MAC_FAIR`` 2 and ``PD_RESP_SPACING`` 2,000 cycles on port 1, the partner
sends valid Pdelay_Req frames back to back at 1 Gb/s for 2 ms while 60 MAC frames
of 1,518 bytes wait on port 1. During the flood at least 80 % of the Syncs and
Follow_Ups of the interval and every MAC frame must leave port 1, the
Pdelay_Resp frames on PHY TX must stay within the spacing (flood time / spacing
+ 3), and ``RESP_DROP`` must count at least half of the requests in
``RX_REQ``.

step_pending (DR-2)
~~~~~~~~~~~~~~~~~~~

``LOCK_COUNT`` is set to 65,535 so the servo stays in acquire, where one large
sample is stepped at once. After 150 Syncs the grandmaster's time jumps by
+20 us, and while the next Sync waits for its Follow_Up the domain is stepped
by +20 us through ``CMD``. The domain must step exactly once (``tod_epoch`` and
``STEP_STATUS``), the servo ``STEPS`` counter must not move, and the time error
must be within 100 ns 40 Syncs later.

announce_trace (DR-8)
~~~~~~~~~~~~~~~~~~~~~

In five rounds the grandmaster sends a good Announce with a pathTrace of two to
six entries, followed back to back by an Announce with a bad FCS and a
truncated Announce, both with another trace. Every Announce that leaves port 1
from 50 us after the round starts must carry the good trace followed by
``CLOCK_ID``, at least one per round. The port 0 error counters must move as
the ingress check of ``atw_ref_pkg`` gives for the two bad frames.

Results on the current design
-----------------------------

The table gives the last run of each top-level test of this document, with
its seed, on the design as it stands. A failing test stays in the suite and
is listed here with its first cause.

============== ==== ====== ==================================================
Test           Seed Result First cause
============== ==== ====== ==================================================
passthrough    1    pass   48 of 48 MAC frames per port, every ingress
                           timestamp exact at 1 Gb/s and 100 Mb/s
pdelay         2    pass   ``NRR`` equal to the model and
                           ``MEAN_LINK_DELAY`` within one LSB on both ports,
                           at both reads
relay          3    pass   62 of 62 relayed Follow_Ups within one LSB
servo_acquire  4    pass   Locked after 50 Syncs, max\|TE\| 0.55 ns, 137
                           relayed Follow_Ups within one LSB
chain (2 hops) 3    pass   max\|TE\| 0.41 ns at hop 1 and 0.68 ns at hop 2,
                           138 relayed Follow_Ups per hop within one LSB
chain_h4       3    pass   max\|TE\| 0.60, 1.02, 0.95 and 1.31 ns at hops 1
                           to 4, 132 relayed Follow_Ups per hop within one
                           LSB
resets         5    pass   28 relayed Follow_Ups within one LSB
speed_change   6    fail   The link partner's meanLinkDelay from two of ten
                           responder exchanges at 100 Mb/s is 3.78 and
                           3.85 us; 58 of 58 relayed Follow_Ups pass
============== ==== ====== ==================================================

The captures of the relay run pass dv/scripts/pcap_check.sh (173 frames, no
fault).

Not covered yet
---------------

- One-step Sync relay and one-step egress editing, transparent-clock editing of
  UDP transit frames, and the seconds rollover inside a one-step edit.
- The faulty-bridge (liar) and storm tests, the BMCA data-set comparison (not
  built), pathTrace relaying, gate and periodic outputs, event inputs and
  1PPS.
- The servo is not compared with the double-precision loop model
  (``atw_servo_model``) at the top level. The offset samples are not visible
  at the ports, so the bad-frame check relies on the relay pairing and on the
  time error.
- Port count other than 4 and domain count other than 4 at the top level.
