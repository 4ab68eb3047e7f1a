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
signal of the design. The models drive and read the design at the falling
edge, or 1 ps after it. The one value they need at the rising edge,
``s_mac_tx_ready`` for the MAC TX model, is sampled by the clock process of
tb_top just before it raises the clock, because a read in a process woken by
the edge would race with the design's update. Every expected peer delay and relay value comes from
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

Test list and build sizes
~~~~~~~~~~~~~~~~~~~~~~~~~

Each line of dv/tests.list names a run, the build it runs on and its
plusargs::

   relay_small top:small +TEST=relay +SEED=3

============== ============================================ ====================
Build          Contents                                     Ports, domains, FIFO
============== ============================================ ====================
``top``        tb_top with four ``atw_ptp`` instances       4, 4, 16
``top:small``  tb_top with four ``atw_ptp`` instances       2, 1, 8
``top:large``  tb_top with four ``atw_ptp`` instances       8, 4, 64
``unit:<dir>`` the unit testbench of dv/unit/<dir>           as in that testbench
============== ============================================ ====================

The size reaches the testbench as the defines ``ATW_TB_PORTS``,
``ATW_TB_DOMAINS`` and ``ATW_TB_FIFO_DEPTH``, which set ``NP``, ``ND`` and
``FIFO_DEPTH``. Every test file is compiled into every size, so a test must
compile for any ``NP`` from 2 to 8 and any ``ND`` from 1 to 4 even where it
runs at one size only. Size a table by ``NP`` or ``ND`` rather than writing
four elements. To add a test at another size, you add a line with a new
name, for example the eight-port pathTrace case::

   trace_large top:large +TEST=announce_trace +SEED=18

``make regress SEEDS=n`` runs every ``top`` line of dv/tests.list (or those
that ``TEST`` names) on *n* seeds, the line's seed x 1000 + 1 to + *n*, and is
not part of CI. It prints each run's seed with the ``make test`` line that
repeats it, for example ``make test TEST=relay SEED=3001``, and ends with the
count of runs and failures, known issues included.

``make test TEST=<name>`` runs one line, and ``TEST`` may hold several names
separated by spaces. A name that has no line runs on ``top`` with
``+TEST=<name>``. ``SEED`` and ``HOPS`` replace the line's values. Every
build is compiled once into ``$(BUILD)/obj/<build>``, the runs start as soon
as the builds finish, ``JOBS`` at a time, and each run has its own folder
and log in ``$(BUILD)/run/<name>`` and ``$(BUILD)/logs/<name>.log``. A run
passes when the simulator exits with status 0 and prints ``TEST PASSED``
and no ``TEST FAILED`` or ``%Error`` line. A wall-clock limit of one hour
(``TIMEOUT`` in seconds) stops a hung run, which is reported as a failure.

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
                             within that cycle, paced by the wire's byte
                             time or, with ``dense`` set, one beat a cycle.
                             A frame with ``stop_beats`` set ends after that
                             many beats without its ``eof``, and the next
                             frame starts ``stop_idle`` cycles later, so its
                             ``sof`` cuts the open frame. TX: paces ``ready``
                             at 1 Gb/s or 100 Mb/s, holds a ``sof`` until the
                             last frame, its preamble and its gap have left,
                             draws the departure inside the accepted ``sof``
                             cycle and after that time, and returns its phase
                             two cycles later. Pacing goes on through a core
                             reset. With ``tx_ready_held`` the test drives
                             ``ready`` instead: high but for random stalls
                             (``tx_stall_pct``) and one hold of
                             ``tx_hold_cycles`` from the first cycle in which
                             beat ``tx_hold_beat`` of a frame is offered
MAC model                    Sends contiguous MAC TX frames paced only by
                             ``ready``; checks MAC RX against PHY RX and the
                             ingress timestamp sideband, leaving out the rest
                             of a PHY RX frame that a core reset cut
APB master                   ``apb_write`` and ``apb_read`` tasks, checks the
                             six access cycles; register names from
                             ``atw_regs_pkg`` (``DOM_CFG(d)``, ``NRR(p)`` and
                             so on). Accesses from processes running in
                             parallel are queued, and each task returns when
                             its own access has ended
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

SRAM models
~~~~~~~~~~~

dv/models/ holds a simulation model of every SRAM macro that ``atw_ram_1p``
and ``atw_ram_2p`` can instantiate (single-port 64, 256, 512, 1024 and 2048 x
64, two-port 64, 256, 512 and 1024 x 32). Each was written from the macro's
pin list in the PDK LEF and datasheet and has the same ports. A read returns
its data one cycle after the enabled read, the output holds while the macro
is not read, and a write with read enable on a single-port macro writes
through. Every bit starts unwritten, and a read returns X for each bit that
has never been written, whatever the bit mask. A read on one port of a
two-port macro of the row the other port writes in the same cycle returns X,
because the datasheet defines no conflict handling. Lint, ``make elab`` and
every test read the models through dv/models.f (the unit tests that use a RAM
wrapper name the file as well). ``make synth`` reads only rtl/atw.f and takes
the macros from the PDK LEF and Liberty files named in syn/config.mk, which
lists every macro of the default build.

Checks
------

The checks below run in every test. A check that finds nothing to compare
still counts its comparisons, and the tests fail when a count they need stays
at zero.

======================== =====================================================
Check                    Rule
======================== =====================================================
MAC RX                   Every MAC RX beat equals the PHY RX beat of 6 cycles
                         earlier, idle cycles included, except that the
                         rest of a PHY RX frame cut by a core reset is not
                         passed. No beat outside a frame, in reset too, and
                         no ``sof`` inside one unless PHY RX cut its frame
                         with that ``sof`` 6 cycles earlier and no core
                         reset met the frame. A frame that a core reset
                         meets must end with its next beat, the ``eof`` beat
                         with ``err``, at the latest 8 cycles after the reset
                         ends
Ingress timestamp        ``m_mac_rx_ts`` = LocalClock of the ``sof`` cycle -
                         ``RX_LAT`` - phase x 0.78125 ns, exactly. The
                         LocalClock model is (cycle - *z*) x 12.5 ns, where
                         *z* is taken from the first frame and must lie
                         within 8 cycles of the reset release
PHY TX                   No idle cycle inside a frame, no beat outside one,
                         an offered ``sof`` held until it is taken, and
                         ``valid`` low in the cycle after an ``eof`` is
                         taken, whatever ``ready`` does. MAC frames
                         unchanged and in order (or cut with ``err`` by a
                         reset). A link-down reset that meets an open frame
                         must end it with the next beat taken, the ``eof``
                         beat with ``err``, and a core reset with the first
                         beat taken in reset. A ``sof`` offered when a core
                         reset begins is taken first. A cut too short
                         to parse counts as a local frame when no MAC frame
                         starts with its bytes and they begin the PTP
                         destination address
Identity                 Every layer-2 PTP message that an instance sends
                         must carry its own ``CLOCK_ID`` and port number, and
                         none may leave before ``CLOCK_ID_HI`` is written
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
                         ``atw_pd_port``: any of the last three when the
                         Follow_Up arrives, or one completed up to the
                         sync ``atw_class_inflight_window`` after it, while
                         its descriptor can still wait for the pair job;
                         cumulativeScaledRateOffset equal to
                         ``atw_rate_ratio`` of the same result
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
                         compare it with the true link delay (2.5 ns). In
                         every test built by ``build_line`` both models
                         initiate peer delay, so port 0 of the first
                         instance answers the grandmaster and the last
                         instance's port 1 answers the partner
TX body memory           Bound checker ``atw_tx_store_chk``: no write reaches
                         a slot held by the builder or owned by another line,
                         a body opens a free slot and fills it in order, a
                         slot passes to the builder or is dropped only with
                         its body complete, the used slots are exactly those
                         of the open lines and the builder, and every word
                         the builder reads equals the word last written to
                         it. ``atw_port_tx_chk`` requires every request
                         handed over to be built or dropped with a counter,
                         never both, and the body flag of a waiting
                         request to be clear exactly for Pdelay_Req and a
                         two-step Sync
Sync records             Bound checker ``atw_sync_store_chk``
                         (dv/checkers/atw_sync_chk.sv): no record word is
                         read while a write-back is due, core reset and the
                         record's port or domain reset clear its valid bit,
                         a valid bit rises only for a record whose job
                         started after the last reset of its port and
                         domain, and a record reset since its last job write
                         reads as zero when a job loads it, from memory or
                         from the working register
PathTrace store          Bound checker ``atw_trace_chk``: a slot named by a
                         posted Announce request, or by a builder from the
                         take to its release, is never granted to a parser
                         and never written, every grant names a slot below
                         the slot count and a free one, and a parser outside
                         port reset is never refused (the unit test
                         overfills the store on purpose and turns this last
                         property off with ``+TRACE_OVERFILL``)
Register bus             Bound checker ``atw_regs_chk``: APB4 responses only
                         in the access phase and exactly three cycles after
                         setup, one ``reg_valid`` pulse for every accepted
                         access and none for a partial write, every
                         ``reg_valid`` one cycle after an accepted setup
                         cycle, and ``CLOCK_ID`` unchanged once set
Timing I/O               Bound checkers ``atw_io_chk`` and
                         ``atw_io_gen_chk``: gate strobes last one cycle, a
                         divide request is held until taken and never
                         divides by zero, no event enters a full FIFO, and a
                         period handed to a start generator has its
                         nanoseconds below one second
======================== =====================================================

Tests
-----

=============== ============================================================ ===========================================
Test            Stimulus                                                     Pass criterion
=============== ============================================================ ===========================================
passthrough     Random frames on PHY RX and MAC TX of ports 0 and 1, first   No check fails, at least 10 ingress
                at 1 Gb/s, then at 100 Mb/s                                  timestamps and 40 MAC frames per port
pdelay          Grandmaster at +100 ppm on port 0 (120 ns), partner at       ``MEAN_LINK_DELAY`` and ``NRR`` of both
                -100 ppm on port 1 (350 ns), both initiating, then           ports equal the model within one LSB,
                ``PD_DELAY_THRESH`` 200 ns and 800 ns                        asCapable set, responder checks pass,
                                                                             asCapable of each port set exactly
                                                                             when its link is within the threshold
relay           Two-step relay port 0 to port 1, then duplicates,            At least 20 relayed Follow_Ups checked,
                Follow_Ups after the next Sync, FCS errors and truncation    none fails
servo_acquire   Grandmaster near 1.7e9 s, instance from reset                Servo locked within 300 Syncs, then
                                                                             max\|TE\| at most 15 ns over 50 Syncs
                                                                             and no step
chain           ``HOPS`` instances, every oscillator within +/-100 ppm       Every servo locked within 300 Syncs,
                with a drift ramp. ``+PDV_NS=n`` adds *n* ns of uniform      then after 20 more max\|TE\| at hop *n*
                link-delay noise to every link and ``+TRAFFIC`` MAC frames   at most *n* x 15 ns over
                of up to 600 bytes to both ports of every hop, as in         ``+CHAIN_SYNCS`` Syncs (100 unless
                chain_4d                                                     given, 50 in the ``chain`` and
                                                                             ``chain_h4`` lines). With ``+TRAFFIC``
                                                                             each port passes at least one MAC frame
                                                                             per Sync interval of the measurement
resets          Core reset, ``PORT_RESET`` inside a PHY TX frame, link       No check fails, the cut frame ends with
                down, ``DOM_RESET``, each in mid-traffic, followed by an     ``eof`` and ``err``, every access after a
                APB access and traffic at once                               reset completes normally
speed_change    Port 1 to 100 Mb/s and back while MAC frames and the relay   No check fails, at least 10 relayed
                run                                                          Follow_Ups checked
corpus          Every frame of the ingress corpus into port 0, one at a      Every RX counter moves by exactly the
                time, then the whole corpus back to back at 1 Gb/s and at    label's amount, replays move them by the
                100 Mb/s                                                     corpus totals, RX_PTP = RX_GOOD + errors
=============== ============================================================ ===========================================

The servo state is polled over APB every 2 Sync intervals, so a test stops
waiting as soon as every servo is locked. Time error is measured from 20 Sync
intervals after lock. A chain run therefore simulates at most 320 Sync
intervals plus its measurement (420 intervals or 51 ms by default), and fails
early when a servo does not lock. A measurement longer than 100 intervals
prints max\|TE\| per hop after every 100, and the watchdog of a run longer
than 420 intervals grows with it. The ``chain_h8`` line of dv/tests_long.list
runs the chain test on the eight-instance build (``top:line8``) with the noise
and traffic of chain_4d (``+PDV_NS=10 +TRAFFIC``) and measures over 200 Syncs.

Timescale
---------

The tests use the compressed intervals given in the interface specification
("Test timescale"). The oscillator of every instance, the grandmaster and the
link partner starts at a random offset within +/-90 ppm and drifts at up to
+/-100 ppm/s, so no clock leaves +/-100 ppm within a chain run. Like
``chain_4d``, a chain run longer than about 820 intervals lowers the drift
limit so that every clock moves by at most 10 ppm over the run.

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

The model ranks signed values by its own compares and never with the
``sort()`` method of a queue. Verilator 5.052 orders a queue of ``longint``
(and of other signed integer types) as unsigned, so a negative delay would
rank above every positive one.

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

The grandmaster's Sync counter starts at 20,000 and, after 30 intervals, is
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
``MULTI_RESP_LIMIT`` is 255 so the port is not blocked there. After each exchange,
``MEAN_LINK_DELAY`` and ``NRR`` must equal the testbench's peer delay model
within one LSB, the delay must be within 2 ns of the true link and the ratio
within 25 ppm of the true oscillator ratio. ``MULTI_RESP`` must count exactly
one event per two-responder exchange.

Between the first single-responder exchanges and the orders, three phases
run. In the first, responder B sends a Pdelay_Resp_Follow_Up
with a wrong responseOriginTimestamp between Resp_A and FU_A, and the
published delay must still match the model and the true link. In the second,
``ALLOWED_LOST`` is 2 and two exchanges in a row are left unanswered.
``STATUS`` must show one and then two lost in a row, asCapable must stay set
after the first and clear after the second, and the next answered exchange
must set it again with the lost count at 0. In the third, ``MULTI_RESP_LIMIT``
is 2 and ``PD_PAUSE`` two intervals. The first two-responder exchange must
leave the port unblocked and asCapable, and the second must block it and
clear asCapable. The first exchange completed after the pause must lift the
block and set asCapable again. ``ALLOWED_LOST`` and ``MULTI_RESP_LIMIT`` are
then set back to 9 and 255.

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
*n* x 15 ns over 50 Syncs.

pdelay_flood (DR-17)
~~~~~~~~~~~~~~~~~~~~

With ``MAC_FAIR`` 2 and ``PD_RESP_SPACING`` 2,000 cycles on port 1, the partner
sends valid Pdelay_Req frames back to back at 1 Gb/s for 2 ms while 60 MAC frames
of 1,518 bytes wait on port 1. During the flood at least 80 % of the Syncs and
Follow_Ups of the interval and every MAC frame must leave port 1, the
Pdelay_Resp frames on PHY TX must stay within the spacing (flood time / spacing
+ 3), and ``RESP_DROP`` must count at least half of the requests in
``RX_REQ``.

pdelay_select (DR-15)
~~~~~~~~~~~~~~~~~~~~~

The set-up of ``pdelay_outlier`` runs with ``PD_SELECT`` set to a median of
three. Twice, one Pdelay_Resp is delayed by 1 us on the wire. The median must
hide it, ``OUTLIER`` must count it once, and ``MEAN_LINK_DELAY`` and ``NRR``
must equal the model (with the selector of ``atw_pd_port``) and stay within
2 ns and 25 ppm of the truth. Then ``PD_SELECT`` is set to the minimum of four,
and three of every four responses are delayed by 40 ns. The published delay
must equal the model and stay within 2 ns of the true link.

pdelay_one_step (DR-9)
~~~~~~~~~~~~~~~~~~~~~~

The grandmaster answers port 0 one-step and the link partner answers port 1
two-step. Both ports must publish ``MEAN_LINK_DELAY`` and ``NRR`` equal to the
model, with asCapable set. Port 1 is then switched to a one-step responder
(``PORT_CFG``). In the next 8 intervals the link partner must check at least
five exchanges against the true link (2.5 ns), and port 1 must build no
Pdelay_Resp_Follow_Up (``SENT(3)``). Last, one Pdelay_Req is sent twice, 5 us
apart. ``REQ_REPEAT`` must move by exactly one and every other request must be
answered.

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

trace_large (DR-7)
~~~~~~~~~~~~~~~~~~

This test runs on ``top:large``. Instance 0 has port 0 as slave and ports 1 to
7 as masters, with a peer delay responder on every port above 1, and
``ANN_INTERVAL`` is 4000 cycles, so the seven builders ask for the same trace
at once. The grandmaster sends an Announce every 25 us for the whole test, so
the parser keeps writing store 0 while the builders read it. After 2 ms every
port must be asCapable. In six rounds of 200 us the received trace alternates
between 63 entries and a shorter one with other entries. The testbench decodes
every Announce on ports 1 to 7, and its pathTrace must equal
``atw_relayed_trace`` of ``atw_ref_pkg`` for the trace of the round or, for a
request queued before the change, of the round before. Every master port must
send at least one Announce with the trace of each round. ``TRACE_UNDERRUN``
must stay 0 on every port, and no PHY TX frame may end with ``err``.

fifo_brim
~~~~~~~~~

This test runs as ``fifo_brim_small`` and ``fifo_brim_large``. Port 0 is the
slave port and every other port is a master port with a responding neighbour.
The testbench records every layer-2 Pdelay, Sync, Follow_Up, Announce and
Signaling frame of PHY RX with the cycle in which its descriptor is pushed
(two cycles after ``eof``). Recording starts at the end of the core reset,
before ``CLOCK_ID`` is written, because every port sends its first Pdelay_Req
when ``CLOCK_ID`` is set and at 8 ports the neighbours answer it while the
rest of the configuration is still written. After 2 ms of normal traffic the
grandmaster's own messages are paused, and four floods of 48 items arrive back
to back on every port at once:

1. Pdelay_Req frames,
2. two-step Sync and Follow_Up pairs and one-step Syncs, on port 0 in the
   grandmaster's own sequence,
3. Announce and Signaling in turn,
4. the Syncs of flood 2 on port 0, and on the other ports a Pdelay_Req, a
   Sync pair, an Announce, a one-step Sync and a Signaling message in turn.

A class holds ``ATW_CLASS_FIFO_DEPTH`` (4) descriptors at every size,
because ``FIFO_DEPTH`` sets only the record, software timestamp and event
FIFOs. The engines bound the wait of a queued descriptor for its read grant,
and at 1 Gb/s a descriptor-making frame needs at least 53.8 cycles on the wire
(a padded two-step Sync with preamble and gap):

======== =============================== ============ ============ ==========================
Class    Longest wait of a descriptor    2 ports      8 ports      Frames of one port in it
======== =============================== ============ ============ ==========================
pdelay   NUM_PORTS x 27                  54 cycles    216 cycles   2 and 5, so overflow is
                                                                   allowed at 8 ports
sync     NUM_PORTS x (5 x (3 x NUM_PORTS 488 cycles   2672 cycles  10 and 50, so overflow is
         + 38) + 24)                                               allowed
announce NUM_PORTS x 23                  46 cycles    184 cycles   1 and 4
======== =============================== ============ ============ ==========================

The specification gives no shortest service time, so no stimulus is certain
to overflow a class, and the test does not require a drop.

Before the first flood and after each flood, the testbench waits until no
descriptor can still be queued (the sync bound plus 8 cycles without a frame)
and reads the counters. The totals since reset must balance: on every port
the pdelay frames equal ``RX_REQ``, ``RX_RESP``, ``RX_RESP_FU`` and
``RX_DROP_PDELAY`` together, and over all ports the sync frames equal
``RX_SYNC`` and ``RX_FU`` plus every ``RX_DROP_SYNC``, and the announce frames
``RX_ANNOUNCE`` and ``RX_SIGNALING`` plus every ``RX_DROP_ANNOUNCE``. ``atw_class_drop_bound`` of the reference
model serves a FIFO of the same depth at the slowest rate the bound allows,
with the recorded push cycles, and each port's ``RX_DROP_PDELAY`` and
``RX_DROP_SYNC`` must not exceed it. The pdelay figure is 0 at 2 ports, so
that counter must stay exactly 0 there. IRQ bit 9 must be set exactly when the
flood dropped a descriptor.

Every Pdelay_Resp on any port must name a Pdelay_Req seen on that port, with
its requestingPortIdentity and a t2 within one LSB of the testbench's ingress
time of that request. Every Pdelay_Resp_Follow_Up must carry the testbench's
egress time of its Pdelay_Resp within one LSB, and every Follow_Up relayed on a
master port is checked by the relay model as in ``relay``. When the grandmaster
resumes, 4 Pdelay_Req spaced by 30 us on every port must each get a checked
response and follow-up, at least 4 x (NUM_PORTS - 1) Follow_Ups must be
relayed, no further descriptor may be dropped and every port must be
asCapable.

Last, ``ENABLE`` of ``PD_CFG`` is cleared and every port gets a flood of
Pdelay_Req. No Pdelay_Resp may leave while ``ENABLE`` is clear, and none may
answer a request of that flood after it is set again. The stopped engine
must take and discard the flood, so ``RX_REQ``, ``RX_RESP`` and ``RX_RESP_FU``
of every port must not move. The stopped engine reads its class at the normal
rate, so ``RX_DROP_PDELAY`` may rise only within ``atw_class_drop_bound`` of
the flood's own push cycles with the NUM_PORTS x 27 bound, and IRQ bit 9 must
be set exactly when a drop was counted. That allowance is 0 at 2 ports and
32 per port at 8.

fifo_full
~~~~~~~~~

This test runs as ``fifo_full_small`` and ``fifo_full_large`` and fills the
two ``FIFO_DEPTH`` deep FIFOs that software reads. Only port NUM_PORTS - 1 has
its link up, with a random ``TX_LAT_1G`` that the testbench mirrors. Two data
frames on PHY RX of that port first set the LocalClock origin of the PHY TX
model from their checked ingress timestamps, because no other frame arrives.

On that port the MAC model sends ``FIFO_DEPTH`` data frames of 64 to 128 bytes
with ``s_mac_tx_sw_req`` and consecutive tags from a random base. The
testbench records the ``sof`` cycle and phase of each frame at PHY TX. With
the FIFO at the brim, ``SW_TS_LEVEL`` must read ``FIFO_DEPTH``, ``SW_DROP``
must read 0, IRQ bit 5 must be set and IRQ bit 8 clear. Then *K* more frames
(3 to 5) are sent, and ``SW_DROP`` must read exactly *K* with IRQ bit 8 set.
The testbench then pops ``FIFO_DEPTH`` entries, and each must have VALID set, the tag of
the next of the first ``FIFO_DEPTH`` frames and the egress timestamp that
``egress_ts`` of the PHY TX model gives for that frame, exactly. The next
read of ``SW_TS_TAG`` must show VALID clear. One more frame must then give
one entry with its own tag and timestamp, while ``SW_DROP`` stays at *K*. A
write of all ones to ``SW_DROP`` must then clear it to 0.

The event FIFO is filled from one random input on domain NUM_DOMAINS - 1 with
a ``FILTER`` of 1 to 4 cycles. Every pulse is longer than the filter and is
followed by a low time of more than twice the filter. After ``FIFO_DEPTH``
events ``EVENT_LEVEL`` must read ``FIFO_DEPTH``, ``EVENT_DROPS`` 0 and IRQ
bit 6 must be set. After *K* more, ``EVENT_DROPS`` must read exactly *K* and
``EVENT_LEVEL`` still ``FIFO_DEPTH``, and the ``FIFO_DEPTH`` events popped must carry the input, domain, step epoch and
timestamp of the first ``FIFO_DEPTH`` pulses as in ``io_event``, followed by
VALID clear. One more pulse must then be captured and checked the same way.

desc_fill (DR-21)
~~~~~~~~~~~~~~~~~

This test runs as ``desc_fill`` at 4 ports and ``desc_fill_large`` at 8 ports.
Port 0 is the slave port and every other port is a master port in domains 0
and 1, with a responding neighbour on every port above 1. After 600 us, when
every port must be asCapable, the grandmaster stops and 84 events follow. In
each event every port receives 12 items back to back at 1 Gb/s, cycling
through Pdelay_Req, a two-step Sync and Follow_Up pair, Announce, a one-step
Sync and Signaling in domains 0 and 1 in turn, so the three class FIFOs of
every port fill while the peer delay, sync and BMCA engines read them. The
Syncs of port 0 carry one sequence per domain, so the relay model pairs them.

One frame of one port is the target of the event, and a reset is placed after
its ``eof`` beat. Even events reset a port by holding ``port_link_up`` low for
1 to 3 cycles, first from the beat before the ``eof`` beat and then from 0
to 40 cycles after the ``eof`` beat. ``port_rst`` therefore rises before the
``eof`` beat and then from 1 to 41 cycles after it (the descriptor is pushed
2 cycles after it). Odd events
write ``DOM_RESET`` of domain 0 or 1 from 0 to 40 cycles after the ``eof``
beat, held for up to two further accesses. The target port and the class of
the target frame (a Pdelay_Req, a Sync or Follow_Up, an Announce or
Signaling) rotate from event to event. The testbench records every
descriptor-making frame of PHY RX with its ``sof`` and ``eof`` cycles. After
the flood it waits until no descriptor can still wait (the in-flight window
below after the last ``eof``) and reads the counters.

The balance follows the rules of the interface specification:

- A frame that meets a port reset from its ``sof`` to two cycles after its
  ``eof`` makes no descriptor. ``RX_GOOD`` must move by exactly the other
  frames of the port and ``RX_FRAMES`` by every frame.
- Every other frame makes a descriptor, which the engine takes (``RX_REQ``,
  ``RX_RESP`` and ``RX_RESP_FU`` of its port, ``RX_SYNC`` and ``RX_FU`` or
  ``RX_ANNOUNCE`` and ``RX_SIGNALING`` of its domain) or the FIFO drops
  (``RX_DROP_*`` of its port). No class may count more than was made.
- A descriptor may be lost without a count only when a reset reaches it while
  it can still wait: pushed at most the in-flight window before a port reset
  of its port, or, for a domain reset, of that domain, started before the
  reset ended and pushed at most the window before it began. The window is
  ``ATW_CLASS_FIFO_DEPTH`` service bounds plus the longest job
  (``atw_class_inflight_window``: 433, 3,786 and 379 cycles at 4 ports, 865,
  9,462 and 747 at 8 ports). For the announce class that is the 5-cycle
  write, ``ATW_CLASS_FIFO_DEPTH`` grant bounds of NUM_PORTS x 23 cycles, the
  5-word read and the evaluation cycle. One port reset can lose at most
  ``ATW_CLASS_FIFO_DEPTH`` + 2 descriptors of a class (the FIFO, the front
  end register and the job), and one domain reset NUM_PORTS times the depth
  plus 2. A Signaling descriptor evaluated while its domain is in reset, or
  with a stale domain epoch, is such a loss, because ``RX_SIGNALING`` counts
  only messages with a current port and domain epoch.
- A read that a port reset cuts is counted in ``RX_DROP_EPOCH`` of its port,
  at most once per port reset of that port. Over all classes, the
  descriptors taken, dropped for a full class and counted in
  ``RX_DROP_EPOCH`` must not exceed those made.
- ``RX_DROP_PDELAY`` and ``RX_DROP_SYNC`` of each port must stay within
  ``atw_class_drop_bound`` for the event's push cycles, and
  ``RX_DROP_ANNOUNCE`` at 0.

Every Pdelay_Resp must answer a Pdelay_Req seen on its port, at most once and
never one that met a port reset, with its requestingPortIdentity and with a t2
within one LSB of the testbench's ingress time of that very request. Every
Pdelay_Resp_Follow_Up must carry the egress time of its own Pdelay_Resp.
Every relayed Follow_Up is checked by the relay model as in ``relay``, which
holds its correction to the ingress time of its own Sync and fails a pair
relayed twice on a port. A pair whose Sync or Follow_Up made no descriptor on
port 0 must never be relayed. The test needs at least 10 checked answers per
port and 20 relayed Follow_Ups.

tx_body_hold (DR-19)
~~~~~~~~~~~~~~~~~~~~

Port 0 of instance 0 is the slave port at 1 Gb/s. Port 1 is a two-step master
port at 100 Mb/s facing the link partner, port 2 a one-step master port at
100 Mb/s whose neighbour signals oneStepReceiveCapable, and port 3 a two-step
master port at 1 Gb/s without MAC traffic. The MAC model keeps a 1,518-byte
frame waiting on ports 1 and 2, so a local frame posted during it waits up
to 9,715 cycles. ``MAC_FAIR`` is 32, so the local frames that pile up behind
one MAC frame all leave before the next. With ``MAC_FAIR`` 8 the lines above
Announce fill every turn of port 1, and its Announce waits about one
interval, as the fixed line priority allows. The testbench sends an upstream Sync every 3,000
cycles, two-step with its Follow_Up in the first half of the test and
one-step in the second, each with its own correctionField,
cumulativeScaledRateOffset and Follow_Up information TLV values. One to three
newer Syncs therefore arrive while a relayed Sync or Follow_Up waits. An
upstream Announce goes every 4,800 cycles with data set A (priority1 100, a
pathTrace of 30 entries) or data set B (priority1 50, synchronizationUncertain
set, 13 entries). No pathTrace entry equals ``CLOCK_ID``, because such an
Announce is discarded as a loop.

``ANN_INTERVAL`` is 30,000 cycles. The test reads ``TX_ANNOUNCE`` without a
break from before the first upstream Announce to the end, so it knows the
cycles (within 5) in which the Announces of each interval were queued. The
three posts of an interval form one group, and every group must hold exactly
one post per master port. The PHY TX model of each port gives the ``sof`` and
``eof`` of every Announce and MAC frame.

In each of 16 rounds the test switches the upstream data set (a BMCA update)
or pulses ``DOM_RESET`` of domain 0, aimed at the Announce of the next group
on port 1 (rounds 0 to 3 and 8 to 11) or port 2. In a waiting round the event
falls at least 600 cycles after the last post and at least 400 cycles before
the end of the MAC frame that the Announce waits behind. A waiting round with
a data set change whose MAC frame leaves room is followed by 1 + 4 + 2 + 4 +
2 x ``NUM_PORTS`` more upstream Announces of the new set (19 at 4 ports, one
per slot of a pathTrace store), 200 cycles apart, before the old Announce can
leave. The round-robin allocation of port 0's store then passes every slot, so
the slot that the old request names is given to one of the new Announces
unless the hold of the posted request keeps it. In a sending round the event
falls 60 to 1,000 cycles after the Announce's ``sof``, and at least 600 cycles
after the last post. When the Announce of that port has left, the event is
counted for ports 1 and 2 as waiting (its post came before the event and its
``sof`` after) or sending (between ``sof`` and ``eof``). A round whose target
case was not reached is tried again in the next interval, at most four times.

Every Sync, Follow_Up and Announce on ports 1 to 3 is rebuilt by
``atw_ref_pkg`` and compared byte for byte, FCS and padding included:

- A relayed Follow_Up or one-step Sync must carry the origin of an upstream
  Sync that the model accepted and that arrived before the relayed Sync left.
  Its correctionField must equal the model from that Sync's own ingress time
  and the departure of the relayed Sync (for a Follow_Up, of its own two-step
  Sync) within one LSB, with one of the last three peer delay results, and
  its cumulativeScaledRateOffset and other TLV fields must be that Sync's.
  A Follow_Up must follow a two-step Sync of its port, once.
- An Announce belongs to the latest group queued before its ``sof``, at most
  20,000 cycles earlier, and each port sends one Announce per group. It must
  carry the data set that the BMCA held at its post whole: the body fields,
  stepsRemoved plus one, flagField octet 1, and the pathTrace followed by
  ``CLOCK_ID``. A set counts as held from 16 cycles before the arrival of its
  upstream Announce ends to 400 cycles after, and a domain reset holds none,
  so no Announce may leave when none was held. An Announce queued before a
  data set change must therefore carry the old set, however long it waited.
  Its sequenceId must follow the last one of the port, except across a
  domain reset between the two posts.
- A queued Announce may be sent or dropped when a domain reset meets it, and
  the test counts the dropped ones. Any other post must lead to a frame on
  every master port.
- SequenceIds of Syncs must advance, except across a domain reset in the
  20,000 cycles before the previous Sync. LogMessageInterval, domain,
  sourcePortIdentity and the fixed fields must be as generated. Where the
  specification fixes no value (flag bits other than twoStepFlag and octet 1
  of Announce, the correctionField of a two-step Sync), the frame's value is
  taken.
- No frame on ports 1 to 3 may end with ``err``, and every upstream Announce
  must be counted in ``RX_ANNOUNCE`` and discarded by none of the three
  qualification checks.

Pdelay frames are not compared here. The link partner holds the answers of
port 1 to the true link delay. The test needs 20 Follow_Ups checked on port 1
and 20 one-step Syncs on port 2, at least one relay on each of the two ports
that left after a newer upstream Sync had arrived, both data sets relayed on
ports 1 to 3, each of the four placements (data set change or domain reset,
while waiting or while sending) reached on port 1 and on port 2, and at least
one Announce that left after a data set change and the eight upstream
Announces that followed it.

records_reset (DR-24)
~~~~~~~~~~~~~~~~~~~~~

Instance 0 relays domain 0 from port 0 to port 1 with a median window of 3
(``PD_SELECT``), a ``PD_INTERVAL`` of 4,000 cycles and a ``PD_TIMEOUT`` of
2,000 cycles. Each round waits for a trigger frame on PHY RX and resets a
given number of cycles after its ``eof`` beat, so that the reset lands inside
the engine job the frame starts: a Pdelay_Resp_Follow_Up (the calculator job
of the peer delay engine) or a Follow_Up (the pair job of the sync engine and
the relayed Follow_Up job of port 1). The rounds are a core reset after each
trigger, port 0 resets 4 to 40 cycles after a Pdelay_Resp_Follow_Up, port 1
resets 2 to 24 cycles after one, a port 0 and a port 1 reset after a
Follow_Up, and 16 and 17 resets of port 0 and of port 1 one after another,
between two exchanges. A port reset holds ``port_link_up`` low for 3 cycles.
Before each reset the cable of the reset port (both cables for a core reset)
is switched between 40 ns and 400 ns, so a result kept from before the reset
differs by 360 ns from the one after it.

In the first cycle after each reset ends (the second cycle after a core
reset, because the port resets follow it one cycle later) the port receives
the neighbour's Pdelay_Resp to the Pdelay_Req sent before the reset, and its
Pdelay_Resp_Follow_Up follows. Both would complete the old exchange if its
record were still taken as current. After the last reset an APB read of
``MEAN_LINK_DELAY_LO`` of the port starts in that cycle too and must read 0.
The peer delay model of the testbench clears the port's exchanges, window,
results and rate reference on every port reset and core reset, and the relay
model drops the pending Sync and stored sequenceId with the slave port.
``EPOCHS`` must advance by the number of resets modulo 16.

The first two exchanges after each reset are read 400 cycles after the model
completes them. After a core reset the two ports are checked by two processes
in parallel, so their APB reads interleave. ``MEAN_LINK_DELAY`` must equal the model's delay within one
LSB and ``NRR`` the model's ratio within one, 0 after the first exchange,
with ``STATUS`` showing the delay valid and the ratio valid only after the
second. The first Follow_Up relayed on port 1 after the reset must pass the
relay model, which holds only the peer delay results published since the
reset. At the end of every round both ports must match the model as in
``pdelay``.

counter_flush (DR-25)
~~~~~~~~~~~~~~~~~~~~~

Instance 0 relays domain 0 from port 0 to port 1 with MAC frames on both
ports, and port 2 has a link without a neighbour, on which the test places
its own frames. The test reads every RC register of the map (sync, BMCA,
servo, clock, peer delay, monitor, timing I/O and every port's RX, TSU, TX and
editor counters, and ``MAX_TE_LO``).

Three times, after 3.5 Sync intervals of traffic, ``rst_n`` is held low for
two cycles and every counter is read back to back, the first access starting
in the first cycle after the reset and each round starting with another third
of the list. The design is then unconfigured, so every counter must read 0
except those that count frames received since the reset: the RX counters of
each port (from the ingress checks of the reference model with no domain
enabled) and ``RX_REQ``, ``RX_RESP`` and ``RX_RESP_FU`` of each port (the
good Pdelay messages received). A value must lie between the count of frames
that ended at least 8 cycles (peer delay, NUM_PORTS x 27 + 30 cycles) before
the access and that of frames that ended by its last cycle. A frame that
began before the reset can add one to ``RX_FRAMES`` only.

With the grandmaster quiet, three probe frames on port 2 each step one
counter in a different block: a Sync of domain 0 (``RX_SYNC``), a Pdelay_Req
(``RX_REQ`` of port 2) and an Announce of domain 0 (``RX_ANNOUNCE``). For
each, 65 probes are read at 0 to 63 cycles after the probe's ``eof`` and once
1,000 cycles after it. A read must give the count before or after the probe,
the late one the count after, and the count after the sweep must be exact. 65
more probes are cleared by a write of 0 at the same offsets and read 1,000
cycles later, which must give 1 or 0: 1 for a clear 0 to 2 cycles after the
``eof`` of a Sync or Pdelay_Req (whose increment cannot come before the
descriptor read), 0 for the late clear. Each sweep must see both outcomes at
least once in reads and in clears, so it crossed the increment.

Last, 96 bad frames, eight kinds of fault (FCS, truncated, version, type,
length, domain, majorSdoId, reserved field) on Sync, Follow_Up, Pdelay_Req
and Announce, go to ports 1 and 2 among the traffic. Each port's 11 RX
counters must move exactly as the ingress checks of the reference model
count every frame of the port, bad and good.

receipt_deadline (DR-26)
~~~~~~~~~~~~~~~~~~~~~~~~

Instance 0 is a slave of domain 0 on port 0 with ``SYNC_RECEIPT_TIMEOUT`` of
4,000 cycles. The grandmaster model sends no Syncs of its own, and the test
sends them in pairs. Sync A restarts the receipt timer, and Sync B ends
*offset* cycles from A's ``eof`` plus the timeout, so it is accepted that many
cycles from A's deadline: both find the engine idle, and their delays from
``eof`` to acceptance differ by at most one descriptor read of another class
(12 cycles). With one-step Syncs, each a pair job of its own, the deadline
passes inside B's job for offsets of -48 to -12, and no timeout may be
counted. With two-step Syncs and the Follow_Up right behind, the Follow_Up's
pair job is open at the deadline for offsets of -120 to -40, and again no
timeout may be counted. Offsets of 96 and 420 cycles must count exactly one
timeout, and with 420 ``SLAVE_PORT`` must show PTSF-lossSync 300 cycles after
the deadline. Offsets of -8 to 40 may count one timeout or none. After every
B, PTSF-lossSync must be clear.

same_cycle_sof (DR-28)
~~~~~~~~~~~~~~~~~~~~~~

The test runs at every size (``same_cycle_sof``, ``same_cycle_sof_small``
and ``same_cycle_sof_large``). Instance 0 relays domain 0 from port 0 to
every other port, each a one-step master port whose neighbour signals
oneStepReceiveCapable, and every port answers Pdelay_Req one-step. The
grandmaster sends a two-step Sync and a Pdelay_Req every 30 us. The PHY RX
adapter of each
port holds a Pdelay_Req of a requester of the test and starts it in the cycle
in which the next ``sof`` is accepted on PHY TX of the same port, so the
TSU of the port takes an ingress event and an egress timestamp in one cycle.
The design answers that request one-step, and the next request meets that
answer's ``sof``, up to 160 requests per port.

Every one-step Sync on PHY TX must match the relay model as in
``onestep_chain`` (correctionField from its own departure, ingress time and
peer delay state within one LSB), and every one-step Pdelay_Resp must carry
t2, the testbench's ingress time of its request in whole nanoseconds, with
the departure minus t2 in correctionField within one LSB. Each port must send
at least 10 one-step Syncs (master ports) and 10 one-step Pdelay_Resps whose
``sof`` met a PHY RX ``sof`` in the same cycle.

egress_commit
~~~~~~~~~~~~~

Instance 0 relays domain 0 two-step from port 0 to port 1, and the link
partner sends Pdelay_Req to port 1, which the design answers two-step. Each
trial waits for a frame that makes the design send on port 1 (an upstream
Sync on port 0 or the partner's Pdelay_Req), counts the accepted beats of the
next frame on PHY TX of port 1 and takes ``port_link_up`` of port 1 low for 3
cycles once a given number of beats have gone, from 1 to the beat before the
last (31 for a Sync, 35 for a Pdelay_Resp). The frame is named from its
messageType byte, or, when it was cut before that byte, from ``SENT`` of its
TX line having moved by one and the other line not at all. A reset that meets
the last beats lets the frame leave whole, and that position counts as
reached, with the frame's follow-up then due. The trials run at
1 Gb/s with intervals of 960 cycles and at 100 Mb/s with 4,000 cycles, and a
position not reached is tried up to five times. ``PD_TIMEOUT`` is seven
eighths of the interval, because the peer delay model closes an exchange
only at the port's next Pdelay_Req. With half an interval (480 cycles at
1 Gb/s), the grandmaster answered one request of port 0 about 0.5 us late,
its Pdelay_Resp_Follow_Up reached the engine after the timeout, and the
design abandoned the exchange as specified. The design's neighborRateRatio
window then ran one exchange behind the model's, so the relayed corrections
of port 1 differed from the model.

A two-step record is committed only when its frame has left PHY TX without
``err``, so no Follow_Up or Pdelay_Resp_Follow_Up may carry the egress time
of a cut frame. Every Follow_Up on port 1 must follow a whole Sync of its
sequenceId and pass the relay model, and every Pdelay_Resp_Follow_Up must
carry exactly the egress time of a whole Pdelay_Resp of its sequenceId and
requestingPortIdentity. After each cut the owning engine must recover: the
next relayed Follow_Up passes the relay model, or the partner completes
another exchange with the design's responder. At most 6 of the 132 positions
may stay unreached. After each speed the peer delay registers of port 0 must
match the model and its ``LOST`` counter must read 0.

tx_gap
~~~~~~

The test runs at 4 ports (``tx_gap``) and at 2 ports (``tx_gap_small``).
MAC TX of port 0 first sends twelve 64-byte frames back to back while the
test holds PHY TX ``ready`` high, except in the first cycle in which beat 14
of the fifth frame or a later one is offered. The eof of that frame has then
just entered the 18-beat editor line. Afterwards instance 0 is grandmaster of
domain 0 on every port with Sync every 1,600 cycles and Pdelay_Req every
2,400 cycles, and in eight rounds every port gets 12 frames, each a MAC frame
of 64 to 200 bytes or a transit Sync (layer 2 or UDP, with up to two tags)
with ``TC_CFG`` 0. ``ready`` stalls at random, 5 to 60 percent of cycles per
port and round. At least one cycle with ``valid`` low must follow each
``eof`` taken, on every port. Every MAC frame must arrive intact, every
transit frame unchanged, and each port must send transit frames and at least
4 local frames.

port_reset_sof
~~~~~~~~~~~~~~

Port NUM_PORTS - 1 sends one 200-byte MAC frame per trial. The test holds PHY
TX ``ready`` low for 12 cycles from the first cycle in which the ``sof`` is
offered, and writes ``PORT_RESET`` of the port 0 to 13 cycles after that
cycle. The port reset takes effect 4 cycles after the setup cycle of the
write, so it lands from 5 cycles after the first offer, inside the hold, to 6
cycles after the ``sof`` was taken. In every trial the offered ``sof`` must
stay until it is taken, and its frame must end with an ``eof`` beat carrying
``err``. Four MAC frames after the sweep must arrive intact.

core_reset_streams
~~~~~~~~~~~~~~~~~~

Every port has a MAC TX frame and a PHY RX frame of 400 to 600 bytes in
flight, with PHY TX ``ready`` low in 30 percent of cycles at random. Once
every port has a PHY TX frame and a MAC RX frame open, the test waits 0, 23,
71 or 140 cycles (plus 0 to 3) and holds ``rst_n`` low for 1 to 4 cycles, 16
trials in all. Every PHY TX frame open at the reset must end with an ``eof``
beat carrying ``err`` with ``valid`` held until it is taken, and every MAC RX
frame open at the reset must end with an ``eof`` beat carrying ``err``. No
beat of the cut PHY RX frame may follow on MAC RX. Two MAC TX frames and two
PHY RX frames of every port after each reset must pass intact.

powerup_streams
~~~~~~~~~~~~~~~

The test powers every instance up inside two frames on each port, with all
ports up at 1 Gb/s. From cycle 0, before the first clock edge, PHY RX shows
one beat per cycle of a frame whose ``sof`` came before the clock started,
and MAC TX offers the tail of a frame without its ``sof``. ``rst_n`` is low in
cycles 0 to 6 with PHY TX ``ready`` high. The PHY RX frame ends with ``eof``
10 to 60 beats after the reset, and MAC TX holds its tail until every beat is
taken. In cycle 200 the test puts a Pdelay_Req on PHY RX and a MAC frame on
MAC TX of every port and writes ``CLOCK_ID``. The ``powerup_streams`` line
runs four instances (16 ports), and ``powerup_streams_small`` and
``powerup_streams_large`` run one instance of 2 and 8 ports.

From cycle 7 on, no beat of the PHY RX frame open at power-up may reach MAC
RX, and the Pdelay_Req must be the only MAC RX frame. It must count once in
``RX_FRAMES``, ``RX_PTP``, ``RX_GOOD`` and ``RX_REQ``, with every other RX
counter at 0, and be answered by a two-step Pdelay_Resp and
Pdelay_Resp_Follow_Up whose t2 and t3 follow the timestamp rule.
``s_mac_tx_ready`` must be low in cycles 1 to 7. Cycle 0 is not checked
because the ready register has no defined value before the first edge.
``HEADLESS_DROP`` must equal the tail beats taken after the reset. PHY TX
must stay idle from cycle 7 until cycle 200 and then send the MAC frame, the
first Pdelay_Req of the port and the answer once each, none with ``err``.
Until the first APB access, ``PREADY`` and ``PSLVERR`` must be low and every
domain must show 0 s, at most (cycle - 5) x 13 ns and step epoch 0.
``irq``, ``periodic_out`` and ``gate_start`` must stay low throughout.

The initial flop values come from ``+verilator+rand+reset+2``, so each line
gives a fixed ``+verilator+seed+<n>`` that repeats its run. Each line also
sets ``+verilator+error+limit+10000``, so that a failing assertion of a bound
checker does not stop the run before the test has reported every port.

rx_sof_cut
~~~~~~~~~~

Every port receives at 1 Gb/s a 64-byte Sync whose ``sof`` is followed by
*k* beats and then, with no ``eof``, by the ``sof`` of the next frame, which
runs to its ``eof``. The second frame is a Pdelay_Req on half of the ports and
a Sync on the others, swapped from trial to trial, and the sequenceId of the
cut Sync is one above that of the second frame. *k* goes from 0, a ``sof``
right after a ``sof``, to 30, every beat but the ``eof`` beat. Six more trials
leave 1 to 40 idle cycles before the cutting ``sof``, and four repeat the cut
at 100 Mb/s. A whole non-PTP frame on every port comes first, so that the
LocalClock model is aligned on a frame that nothing cuts.

MAC RX must repeat every beat of both frames, and the cutting ``sof`` must
appear inside the open MAC RX frame once per trial and port. The
``m_mac_rx_ts`` of both frames, the cut one too, must be the ingress time of
the frame's own ``sof`` by the timestamp rule. After each
trial the 16 RX counters of every port must equal the totals of the ingress
check model, which takes the cut frame as the bytes that arrived with
``err`` set. A cut Sync of 18 bytes or more is a PTP frame and counts in
RX_ERR_FCS, and a shorter one counts in RX_FRAMES only, because its headers
do not end before its last four bytes. Every Pdelay_Req must get exactly one
Pdelay_Resp with its sequenceId, its sourcePortIdentity and its ingress time
as t2, counted in ``RX_REQ`` and ``TX_RESP``, and no Sync may be answered.
``RX_SYNC`` of domain 0 must count the whole Syncs only. It is read 1,200
cycles after the last ``eof``, once every descriptor has been taken. No
port is asCapable, so every port is disabled in the domain and a Sync has no
effect beyond that count.

apb_reset
~~~~~~~~~

The grandmaster and the link partner run while the test drives the APB of
instance 0 by hand and holds ``rst_n`` low during one access. Each access is
a read of ``ID``, a write of ``SCRATCH`` or a write of ``PD_INTERVAL``, and
the reset lasts 1, 3 or 12 cycles from the setup cycle or from access cycle
1, 3 or 5, 36 accesses in all. ``PSEL`` and ``PENABLE`` stay high through the
reset, so the first cycle out of reset counts as a new setup cycle.
``PREADY`` must rise in the sixth cycle after that one, with ``PSLVERR`` set,
and a read must return 0. The test watches for 200 cycles after the reset.
After each access ``SCRATCH`` must read 0 and ``PD_INTERVAL`` its reset value
of 80,000,000, so the refused write changed nothing. A read of ``ID`` and a
write of ``SCRATCH`` that reads back must then work as usual.

latch_reset
~~~~~~~~~~~

The test brings the registers away from their reset values, resets the core
for two cycles and reads every register back. Port 0 has a 70 us link, so
``MEAN_LINK_DELAY`` has a high word. Domain 1 is loaded to 0x1234_89ABCDEF s
and takes two events on input 0, and port 1 takes two software timestamps of
MAC frames. The test pops one entry of each FIFO, so the FIFO still holds the
other and the latched words hold the popped one. After three servo samples
domain 0 is stepped by -0.5 s from the APB, which gives ``LAST_OFFSET`` and
``MAX_TE`` high words at the next sample. The test then writes ``SNAPSHOT``,
and each latched word that the check relies on must read other than 0. It
quiets the links and writes a value other than its reset value to every
writable field that leaves the timestamps alone.

After the reset, the event and software timestamp words and the high words
of ``LAST_OFFSET``, ``MAX_TE`` and ``MEAN_LINK_DELAY`` must read 0 on every
port and domain, both before and after the read that pops or latches them.
Then every register with a reset value in the register tables, except the
reset epochs and the FIFO heads that pop, must read that value.

step_wrap
~~~~~~~~~

Port 0 of instance 0 is slave to the grandmaster, which sends a Sync and
Follow_Up pair only when the test asks. ``KP`` and ``KI`` are 0 and
``STEP_THRESHOLD`` is 1 ms, so after its first step the servo sends no adjust
and each sample only sets ``LAST_OFFSET``. The SET registers of domain 0
hold +1 us, so each step through ``CMD`` moves the domain by 1 us. Pairs with
the Follow_Up 4 us behind the Sync bring the servo to the grandmaster, and
then one such normal pair is checked.

For 1, 15, 16, 17 and 32 steps the test sends a pair with the Follow_Up
4,000 cycles behind the Sync and writes that many steps 50 cycles after the
Sync's ``eof``. The step count of ``STEP_STATUS`` must move by the number of
steps and its 4-bit epoch by that number modulo 16, so 16 and 32 steps leave
the epoch where it was. The pair across the steps must add nothing to
``SAMPLES`` of the servo or of the Sync engine, and ``LAST_OFFSET`` must not
move. The normal pair after it must add exactly one sample, with
``LAST_OFFSET`` within one LSB of the reference model. The model takes the
Sync's ingress time by the timestamp rule, the origin and corrections of the
pair and any meanLinkDelay that it published.

step_wrap_desc
~~~~~~~~~~~~~~

The setup is that of ``step_wrap`` with port 0 at 100 Mb/s, so that a Sync is
about 400 cycles long on the wire. The first cases send pairs with the
Follow_Up 4 us behind the Sync. From the Sync's ``sof`` the test writes 1, 16
or 17 APB steps, each once ``STEP_STATUS`` shows the one before, or pulses
``DOM_RESET`` of domain 0 that many times, each write once the one before has
taken effect. All of them must end before the Sync's ``eof``. The pair must
add no sample and leave ``LAST_OFFSET`` alone, and after the resets the
Follow_Up must count once in ``FU_NO_MATCH`` and the Sync not in
``DISCARD_STALE``. A normal pair checked against the model follows each case.
The monitor case then steps domain 1 by 1, 16 and 17 steps between two
comparisons of domains 1 and 2, and that comparison must be skipped.

The last case sends single Announces from the grandmaster, whose priority1 of
100 is better than the instance's, on port 0. It runs first with the
configured roles (port 0 slave, port 1 master) and then with ``AUTO`` set.
Each Announce follows one domain reset, after which ``ROLE_STATUS`` must
match the model and ``GM_INFO`` must show no grandmaster. Then 15 or 16
domain resets fall between the Announce's ``sof`` and its ``eof``, so they
come before the BMCA reads its descriptor. Such an Announce is stale and must
leave ``ROLE_STATUS``, ``NBR_STATUS``, the recorded grandmaster and
``RX_ANNOUNCE`` with the discard counters unchanged. In the control case 16
resets come before the ``sof``. That Announce must count once in
``RX_ANNOUNCE``. With the configured roles it must record the grandmaster in
``GM_INFO``, ``GM_QUALITY``, ``GM_ID`` and ``GM_STEPS_REMOVED``. With ``AUTO``
it must make port 0 slave as the model gives it, and it leaves the recorded
grandmaster alone, because a new slave port records it from its next
Announce. The PTSF flags of ``GM_INFO`` are not compared.

pdelay_negative
~~~~~~~~~~~~~~~

A responder of the test answers every Pdelay_Req of port 0 two-step on a
40 ns link, with the Pdelay_Resp 2 us after the request and its follow-up
1.5 us later. It reports t2 early by a chosen error, which lowers the delay
by half the error and leaves the ratio alone, because the ratio uses only t3
and t4. The grandmaster runs at -30 ppm and instance 0 at +20 ppm, with
exchanges every 10,000 cycles. An error of 175.55 ns gives t4 - t1 =
2,080.47 ns and t3 - t2 = 2,176.02 ns, a delay of -3,131,101 x 2^-16 ns
(about -47.8 ns), and the model's delay must be within 1 ns of it.

Each check reads the registers of port 0. ``MEAN_LINK_DELAY`` must be within
one LSB of the model and ``NRR`` within one of it. asCapable must be set
exactly when the model has a delay and a ratio and the delay is at most
``PD_DELAY_THRESH``, so a negative delay passes every threshold. The test
checks the third to sixth exchanges with a window of 1 and no gate, and then
the negative delay with thresholds of 0 and 30 ns. With no error the delay
is +40 ns. Its first check is made with the 30 ns still in force, so
asCapable must clear when the delay is published, and it is then checked
with thresholds of 30, 60 and 800 ns. Four rounds of 14
exchanges follow, with windows of 3 and 5, the median with ``PD_GATE``
100 ns and the minimum with 60 ns, and t2 errors of 0 to 520 ns, so delays
of +40 to -220 ns. Every exchange is checked, and ``OUTLIER`` must move by
the model's count in each round. The negative delay comes back last, with a
window of 5, the minimum and thresholds of 0 and 800 ns.

pdelay_enable
~~~~~~~~~~~~~

The grandmaster model answers port 0 on a 120 ns link at +30 ppm, and the link
partner answers port 1 on a 250 ns link at -40 ppm. Peer delay runs every
10,000 cycles with a timeout of 5,000. The test records each Pdelay_Req that
leaves PHY TX of ports 0 and 1 with its ``sof`` cycle and sequenceId, and
clears ``PD_CFG.ENABLE`` in five cases:

1. From the power-up reset, with ``PD_CFG`` written 0 before ``CLOCK_ID``.
2. Between exchanges, about 1,500 cycles after the last request.
3. With a Pdelay_Req waiting, on port 0 and then on port 1. PHY TX is held
   inside a 1,500-byte MAC frame from about 2,800 cycles before the request
   falls due. A Pdelay_Req of the test's own requester is answered first, so
   its Pdelay_Resp is the request that the port takes behind the frame.
   ``TX_REQ`` must not have moved 2,000 cycles after the due cycle. The test
   then clears ``ENABLE`` and releases PHY TX.
4. While a Pdelay_Req of port 1 is on PHY TX, so that its exchange is open.
   That request must end without ``err``.
5. After a core reset, as in the first case.

``ENABLE`` stays clear for five intervals. In that time no Pdelay_Req may
start on either port, ``TX_REQ`` and ``LOST`` must not move, and asCapable
must be clear. The model drops every exchange that it opens in that time,
as the engine drops the answers. When ``ENABLE`` is set again, the first
Pdelay_Req of each port must start within 1,000 cycles of the write, because
it falls due at once. It must carry the sequenceId after the last one seen
on that port, or 1 in the first and last cases. After cases 1, 2, 4 and 5,
once the model has published five exchanges of each port, ``MEAN_LINK_DELAY``
and ``NRR`` must match the model and ``LOST`` must not have moved. A
Pdelay_Resp posted before the clear may leave, and the test does not look at
it. The test also runs on two ports (``pdelay_enable_small``).

trace_port_reset
~~~~~~~~~~~~~~~~

Instance 0 relays domain 0 from port 0, which runs at 100 Mb/s, to port 1.
The grandmaster's own Announces are off, and the test sends 182-byte
Announces with a pathTrace of 12 entries, the grandmaster's first. In each
of 6 cases one Announce is relayed, and then the test sets bit 0 of
``PORT_RESET`` 169, 169, 250, 500, 800 or 1,000 cycles after the ``sof`` of
the next Announce on PHY RX and clears it 20, 80 or 50 cycles later. Every
reset ends before that frame's ``eof``, due 1,152 cycles after its ``sof``.
Once ports 0 and 1 are asCapable again and domain 0 has left PTSF-lossSync,
one more Announce is sent.

The bound checkers must stay quiet while the frame is cut. The Announces
before and after the cut must each leave port 1 within 120,000 cycles, with
their whole trace and the clockIdentity of instance 0 added. No Announce on
port 1 may ever carry an entry of the cut trace after the grandmaster's.

tsu_core_reset
~~~~~~~~~~~~~~

Instance 0 relays domain 0 from port 0 to port 1 with MAC traffic on both
ports, and the grandmaster, instance 0 and the link partner run at +25, +50
and -35 ppm. Peer delay runs every 10,000 cycles with a timeout of 5,000,
and ``PD_CFG`` is off while the intervals are written. The test finds a
``sof`` that PHY TX takes at the next rising edge, and holds ``rst_n`` low
from 1 to 6 cycles after that edge for 2 to 5 cycles, 24 resets in all, on
ports 0 and 1 in turn. MAC frames in flight at a reset may be cut. After
each reset the test writes the configuration again, with ``PD_CFG`` written 0
before ``CLOCK_ID``. No Pdelay_Req may leave either port until ``PD_CFG`` is
set again, and the model takes no exchange before that write, because the
engine drops Pdelay messages while it is off and the request of the write
abandons an open exchange. The test then waits up to 400,000
cycles, until at least two relayed Follow_Ups have passed the relay model,
each peer has checked two complete exchanges with the design's responder and
the model holds four exchanges of each port. The first two counts must be
reached, and after the next exchange of both ports the peer delay registers
of both ports must match the model.

reset_sweep
~~~~~~~~~~~

The test lands a reset in every state that the reset cover points of
dv/checkers/atw_cover.sv name, and checks the recovery after each one. It
runs in four lines, one per group of engines (``+RSW_GROUP``):

================== ============== ==========================================
Line               Reset          Placed after
================== ============== ==========================================
reset_sweep_pdelay core           Pdelay_Resp_Follow_Up on port 0 or port 1
reset_sweep_sync   core           Sync and Follow_Up on port 0
reset_sweep_io     core           the outputs of the timing I/O are enabled
reset_sweep_domain port, domain   Sync on port 0; lock, acquire, holdover
================== ============== ==========================================

Instance 0 relays domain 0 from port 0 to port 1 with the peer delay settings
of ``records_reset`` and a Sync interval of 2,441 cycles (2^-15 s). ``KP``
and ``KI`` are four times their defaults and ``P_HOLD`` a quarter of it, so
the loop gains per interval are those of the default interval. The test reads
the state registers of the engines of instance 0, so it is left out of the
netlist build. A monitor takes the same signals as each cover module, in the
cycle before each rising edge, and prints every state that a reset lands in
for the first time.

Each round waits for its trigger frame and then scans up to 600 cycles after
its ``eof``. It resets the core (``rst_n`` low for two cycles) in the first
cycle in which any engine is in a state that no reset has landed in yet, and
a scan that finds none ends the round without a reset. A group ends when its
engines have landed in every state, after 40 resets, or after three scans
in a row without a new state. Both cables are switched between 40 ns and
400 ns at each core reset, as in ``records_reset``, so a result kept from
before the reset is far from the model. After each core reset the test
writes the configuration again and checks:

- the first two exchanges of both ports, as in ``records_reset``;
- the first relayed Follow_Up, which must pass the relay model;
- the servo of domain 0, which must be locked within 100 Sync intervals
  (polled every two);
- 26 counters (the 11 RX counters, ``TX_REQ``, ``RX_REQ`` and ``TX_RESP`` of
  ports 0 and 1, and ``RX_SYNC``, ``RX_FU``, ``TX_SYNC`` and ``TX_FU`` of
  domain 0), read after the first relayed Follow_Up and again after the
  relock. Between the two readings each counter must move by at least the
  frames that the testbench recorded well inside the span (received frames by
  ``eof``, sent frames by ``sof``, 300 cycles of lag allowed) and at most
  those that touch it.

In the I/O line the grandmaster is quiet and domain 0 is loaded to 100 s.
Each round enables a 1PPS output, two periodic outputs (2,000 ns and
3,125 ns) and a gate (4,000 ns) of domain 0, then steps domain 0 by 1 us, so
the engine aligns the four generators again one after the other, and scans
from the step. After the reset the outputs are set up again and
every output with a period below 100 us must give four starts that the start
model of ``io_out`` accepts. The outputs must also give four starts before the
first reset.

The domain line first finds the cycle after a Sync on port 0 in which the
builder of port 1 starts to prepare the relayed Sync, and resets port 1
(``port_link_up`` low for 3 cycles) at each cycle from 8 before that to 2
after it, until one reset lands in the prepare state. After each the first
two exchanges of port 1 and the first relayed Follow_Up are checked as above.
Then ``DOM_RESET`` of domain 0 is set for 8 cycles while the servo is locked,
while it acquires, and in holdover after the grandmaster stopped sending.
The servo must read free-run or acquire right after each domain reset and
lock again within 100 Sync intervals, and the counters above must balance
over the three domain resets.

one_step_sync
~~~~~~~~~~~~~

Instance 0 relays domain 0 from port 0 to port 1 with ``ONE_STEP_TX`` set on
port 1 and ``ONE_STEP_RX`` on port 0. The testbench watches the Sync and
Follow_Up requests that port 1 takes from the sync engine. After 40 Syncs the
link partner sends one message interval request Signaling with
oneStepReceiveCapable set, and ``ONE_STEP_OPER`` bit 1 must follow within 5
Sync intervals. From then on every Sync request on port 1 must be one-step with
twoStepFlag clear, and its ``ATW_Q_RATE`` and the correctionField and body posted
with it (taken from the sync engine's body writer when it copies them) must equal
the relay model of instance 0 (``ATW_Q_REF`` within one LSB of
``atw_upstream_tx_time``).
The editor formula applied to the request at a random departure 1 to 20 us after
the upstream ingress must also give the two-step relay correction
(``atw_relay_corr_spec``) within one LSB. At least 20 requests are checked with
a two-step grandmaster and 20 more after it switches to one-step. Sequence ids
must advance by one, and a Follow_Up may only follow a two-step Sync. Last, the
instance becomes grandmaster with port 0 disabled, and 18 to 21 one-step Sync
requests with ``ATW_Q_ORIGIN_NOW`` and ``ATW_Q_HAS_BODY`` set, zero REF and RATE, and a
zero correctionField and body posted with them must reach port 1 in 20
intervals, with ``TX_FU`` unchanged. The body is needed for the Follow_Up
information TLV of the frame.

sync (unit)
~~~~~~~~~~~

The unit testbench dv/unit/sync/tb_sync.sv drives ``atw_sync`` alone with 4
ports and 2 domains (``make test TEST=sync``). A multiplier model accepts at
random and answers 4 cycles later, the ports take TX requests at random, and
each two-step Sync gets its egress record 40 cycles after it is taken. Domain
0 has its slave port on port 0, a two-step master port 1 and a one-step master
port 2. Domain 1 is grandmaster with a two-step port 1 and a one-step port 3.
Sixty upstream Syncs arrive 2,500 cycles apart, the first 30 two-step with
their Follow_Ups and the rest one-step, with random corrections,
cumulativeScaledRateOffset, meanLinkDelay and neighborRateRatio, while ports 1
to 3 keep their descriptor queues full of Syncs that the engine must count and
ignore. In every third one-step round, half way between two upstream Syncs,
port 0 also gives a one-step Sync whose originTimestamp matches no upstream
Sync, read as stale (``desc_word_drop`` on its last word, as after a port
reset). No request or offset sample may come from it, and every such Sync
must have been read as stale by the end of the run. Every relayed Follow_Up must equal ``atw_relay_corr_spec`` within one
LSB, every one-step relay request must pass the checks of ``one_step_sync``,
every grandmaster Follow_Up must carry the domain egress time of its record,
every offset sample must equal ``atw_offset_sample``, and ``REC_MISMATCH`` must
stay zero. The sequence rules are then checked on the slave port. A Sync that
repeats the last accepted sequenceId must move ``DISCARD_STALE`` by one, a
Follow_Up whose sequenceId is not that of the pending Sync must move
``FU_NO_MATCH`` by one, and a Sync whose descriptor carries another port epoch
must leave ``LAST_SEQ`` unchanged. Last, domain 0 is reset in the cycle after
a one-step Sync is accepted, while its slave record is still being written
back and its pair runs. The pair must send no sample, the slave record must stay
invalid, ``LAST_SEQ`` must read invalid, and a Sync with the same sequenceId
must then be accepted and give a sample. Then, with ``SYNC_RECEIPT_TIMEOUT`` at
1,000 cycles, 40 one-step Syncs follow each other, each pushed so that its
slave record load should start 2 cycles before the receipt deadline of the one
before, from the latency the previous Sync showed. At least one must do so, every receipt
timeout must come a whole timeout or more after the last accepted Sync, and
``RECEIPT_TIMEOUT`` must move by the timeouts seen. The engine and front end checkers are bound in, so the job length
and the service bound of the interface specification are checked in every
cycle of the flood. The descriptor stores of the ports are modelled by
dv/env/atw_desc_bfm.sv, which answers a request, holds the read port of a port
busy in a quarter of the cycles at random for the other engines, and sends the
words on consecutive cycles. The bmca unit testbench uses the same model.

desc (unit)
~~~~~~~~~~~

The unit testbench dv/unit/desc/tb_desc.sv drives one ``atw_desc_store``
(``make test TEST=desc``) for 200,000 cycles. The source opens a slot as a
frame start would, writes the words of a descriptor of a random class and
random contents in a random order with random gaps, and closes the slot at
least 31 cycles after the open, with the last word in the close cycle. One
close in ten returns the slot unwritten (keep clear). Port resets of one to a
few cycles come at random, each advancing the port epoch, and land inside
writes as well as reads. Three engine models request the head of their class
at random, fast and slow in alternate phases of 20,000 cycles so that every
class fills. The testbench keeps its own model of each class's contents and
of the slot under write, and checks the open answer, ``class_room`` at every
close and ``desc_valid`` in every cycle against it, every word of every read
against the descriptor written, the words on the consecutive cycles after the
grant with the last flag on the last one, and the drop flag against a port
reset between the grant and the last word. At the end every accepted
descriptor must have been delivered, dropped in a read or cleared by a port
reset, the RX_DROP_EPOCH event must have fired once per dropped read, every
class must have been full at least once and at least one slot must have been
returned. The store checker dv/checkers/atw_desc_store_chk.sv is bound in and
asserts in every cycle that every slot is in exactly one place (free, queued,
being written or under read), that the level of each class equals its queue
in a shadow model, that words land only in the open slot and never in a slot
under read, that a kept slot holds every word of its class, and that the data
read equals the data written. It is bound into the top-level builds as well,
where the parser checker (dv/checkers/atw_port_rx_chk.sv) also asserts that
every word of a kept descriptor, whether written before its verdict or after
it, equals the word of the descriptor assembled at the verdict, and that a
descriptor still being written after its verdict is a sync or pdelay one and
is finished within four cycles.

offset (unit)
~~~~~~~~~~~~~

The unit testbench dv/unit/offset/tb_offset.sv drives ``atw_sync_offset``
alone (``make test TEST=offset``). Each sample is held for three cycles, and
the offset must equal ingress minus origin minus correction, worked in 128-bit
integers of 2^-16 ns in the testbench and split into seconds and nanoseconds
in [0, 10^9), with ``fit`` set. The samples put the nanosecond difference on
every value from -10^9 - 3 to -10^9 + 4, with and without a fraction borrow,
and on each side of 0 and 10^9, followed by 20,000 random samples with
corrections up to 2^29 ns of either sign.

regs (unit)
~~~~~~~~~~~

The unit testbench dv/unit/regs/tb_regs.sv drives ``atw_regs`` through an APB
master (``make test TEST=regs``) and keeps its own model of the global
registers, the derived port and domain resets and the epochs, checked every
cycle. Every access must take six access cycles, and each unit bus must carry
exactly the accesses of its own window one cycle after the global block. A
model unit answers one word in the clock window.

Three counter units stand in the servo, sync and peer delay windows, each an
``atw_count_store`` behind a one-word-per-counter decode: 40 counters in memory
and 10 in flops, with counters 5 and 6 of each ten taking up to four
increments a cycle, and 80 single-step counters in memory, the size of the
peer delay block at 8 ports (a 256 x 32 macro and a 7-bit index). After 3,000 random accesses, 4,000 rounds read and clear
counters under no, sparse, dense and full increments (every counter at its
largest step in every cycle), a clear often followed at once by a read of the
same counter. Four times the core reset goes low for one cycle in mid-traffic, and
every counter is read from the first cycle after it. The testbench counts the
increments itself and applies a read or clear at access cycle 3, as the
interface specification states, and checks every read against that count. It
also counts, from the store's own signals, the increments that land in the
cycle of a read, of a clear and of a flusher visit, the reads with the zero
flag set and the reads of a sum still on its way to the memory, and fails when
any of them stays below its minimum. The bound checker ``atw_count_store_chk``
runs in the same build and checks every read against its shadow count and
every pending count for overflow.

tsu (unit)
~~~~~~~~~~

The unit testbench dv/unit/tsu/tb_tsu.sv drives ``atw_tsu`` with port index 3,
store depth 4 and its checkers bound in (``make test TEST=tsu``). It builds the
expected record and software timestamp of every frame from its own stimulus:
the handle and sequenceId it sends, and the LocalClock and domain 0 values of
the ``sof`` cycle plus phase x 0.78125 ns. Every frame ends 16 cycles after its
``sof`` with an ``eof`` beat, with ``err`` where the step says so, and a
record is expected only from a frame that ends without ``err``. Every record an
engine takes is
compared field by field with the oldest expected one, and every software
timestamp is read in register order (SW_TS_TAG, then SW_TS_FRAC to
SW_TS_SEC_HI) and compared. The steps are:

============================================ ==================================
Step                                         Checked
============================================ ==================================
5 frames with no phase strobe                PHASE_LATE 5, REC_DROP 0, SW_DROP 0
3 frames while engine 1 is ready at random   3 records, SW_TS_LEVEL 3, 3 software
                                             timestamps, then VALID clear and
                                             SW_TS_LEVEL 0
1 frame whose tag is read in the cycle after Tag with VALID, SW_TS_LEVEL 0
the push, before the head is fetched
10 frames while no engine is ready           REC_DROP 6, SW_DROP 6, SW_TS_LEVEL 4
Engine 0 ready                               4 records in 4 consecutive cycles,
                                             then 4 software timestamps
2 frames, then a port reset                  SW_TS_LEVEL 2, then no record,
                                             SW_TS_LEVEL 0 and VALID clear
2 frames, then a third whose commit cycle is Exactly 1 record taken in that
the only cycle with engine 0 ready           cycle, then all 3 in order
2 frames, then a third whose write cycle is  Exactly 1 record taken in that
the only cycle with engine 0 ready           cycle, then all 3 in order
3 frames cut by ``err`` and 1 by a port      No record taken, REC_DROP still 6
reset, all after their records were written,
while engine 0 is ready
1 frame that ends without ``err`` while      Record first offered 2 cycles
engine 0 is ready                            after the ``eof`` cycle, then taken
46 ingress frames, one per offset of -14 to  Ingress sums and ``rx_sof_ts`` in
8 cycles against an egress frame that asks   the cycle MAC RX takes it, the
for a record, domainNumber 9 or 10 cycles    egress domain time 6 cycles after
after the ingress ``sof``, Sync (with        the egress ``sof`` and every
ASYMMETRY) and Pdelay_Req alternately, RX    record, against the testbench's
latency and ASYMMETRY set                    own sums
3 frames for engine 3                        REC_DROP 9
A write to REC_DROP                          REC_DROP 0, PHASE_LATE 5, SW_DROP 6
A write of 0 to SW_DROP                      SW_DROP 0
A write of 1 to PHASE_LATE                   PHASE_LATE 0
============================================ ==================================

The test passes when all 256 checks match. The store checker
(dv/checkers/atw_tsu_chk.sv, bound to every ``atw_tsu_store``) asserts that
the level follows commit and pop exactly and never passes the depth, that
only a written slot is committed, that the single RAM port never serves a
write and a fetch together or fetches from an empty store, that the head
stays unchanged until it is taken and is filled within one cycle of a commit
into an empty store, and that entries leave in commit order, against a queue
of the committed data. The TSU checker follows the frame on PHY TX and
asserts that a record is written only inside a frame and with that frame's
handle, and that it is committed exactly at an ``eof`` of the same frame
without ``err`` and outside port reset. It also asserts that the shared adder
grants one sum a cycle, the lowest waiting requester first, that the two
egress sums never wait, that the MAC RX sum of every ingress ``sof`` leaves
the adder by five cycles after it and that ``rx_ts_valid`` comes 4 to 6 cycles
after ``rx_meta_valid``, one cycle later for each ``sof`` since
``rx_meta_valid``. Each ``sof`` is followed on its own, because a ``sof`` that
cuts a frame can come in the cycle after the frame's ``sof``.

servo (unit)
~~~~~~~~~~~~

The unit testbench dv/unit/servo/tb_servo.sv drives ``atw_servo`` alone with 4
domains and its checker bound in (``make test TEST="servo servo_full_gain"``).
A multiplier model accepts at random and answers 4 cycles later. Each domain
clock is integrated in 2^-32 ns from its drift and the FREQ and STEP commands,
and a sample with 1 ns of noise is taken every 9,766 cycles and delivered
300 to 1,800 cycles later. A double-precision model of the loop in the
testbench gives every expected command, and commands are matched in order for
each domain. Domain 3 is also followed by ``atw_servo_model`` from
``atw_ref_pkg``, whose adjust and state must agree with the testbench model at
every sample.

In the last phase domain 3 is locked and loses one, two or three Sync samples
in a row, nine times. ``FREQ_ADJ`` must equal the adjust of
``atw_servo_model`` 6,000 cycles after the last PI sample, and the
integral-only adjust of ``hold_expired()`` ``P_HOLD`` + 18 cycles after it,
and the clock must run at that adjust. The nine rounds are repeated with
``P_HOLD`` 0, where the PI adjust must stay in force. The checker requires the
integral-only FREQ within 16 cycles of the end of ``P_HOLD``, never earlier,
with the clamped integral as its value.

========================================= =================== ===================
Figure (seed 1)                           ``servo``           ``servo_full_gain``
========================================= =================== ===================
max\|TE\| after lock, domains 0 to 2      0.91, 1.26, 0.86 ns 0.91, 1.26, 0.86 ns
Intervals to lock after -90, +90 ppm      21, 41              21, 208
max\|TE\|, lost samples, ``P_HOLD`` 12000 1.54 ns             1.00 ns
max\|TE\|, lost samples, ``P_HOLD`` 0     1.79 ns             1.67 ns
Integral-only commands matched            13                  13
========================================= =================== ===================

Monitor and timing I/O tests
----------------------------

These tests drive the monitor and the timing I/O of instance 0 through the
registers and the ``pps_in``, ``event_in``, ``periodic_out``, ``gate_start``
and ``gate_phase`` pins. Their expectations come from the monitor and I/O part
of the reference model (dv/ref/atw_ref_monio.svh), which is included in
``atw_ref_pkg``. The testbench records the ``tod_*`` outputs of every domain
in every cycle, so a start, a 1PPS edge or an event is checked against the
domain time of the exact cycle that the interface specification names.
Every pin edge is driven at a random point between 0.5 ns and 5.5 ns after
a falling ``clk`` edge, so the first rising edge that samples it is known.

liar (DR-13)
~~~~~~~~~~~~

The grandmaster reaches the instance twice. Domain 0 (Global Time) comes
through port 0 from an upstream bridge model, and domain 1 (its secondary)
comes through port 2 from a second sender that shares the grandmaster's
oscillator, so both domains follow one time base over independent links.
Oscillators and drift are those of the chain test. The monitor runs at its
reset values (50 ns, 8 comparisons, one comparison every 9766 cycles) with
``MON_PRIMARY`` 0 and ``MON_SECONDARY`` 1. After both servos lock and 20 more
Sync intervals, the comparison is enabled and 2,000 clean Sync intervals
follow. ``MON_FAULTS`` must stay 0, ``irq`` (bit 4 enabled) must stay low and
at least 1,990 comparisons must be counted. The bridge model then adds 100 ns
to the correctionField of every Follow_Up of domain 0. ``irq`` must rise
within 16 Sync intervals of the first changed Follow_Up, with FAULT and
ACTIVE set, ``MON_FAULTS`` 1 and ``MON_DIFF`` above 50 ns. The test prints
the largest difference of the two domains that the testbench measured in the
clean run and the delay to the flag in Sync intervals.

mon
~~~

The comparison is checked on the Global Time pair (domains 0 and 1, 50 ns and
8 comparisons) and on the Working Clock pair (domains 2 and 3, 100 ns and 3
comparisons, with the secondary ahead), with ``MON_PERIOD`` 2000. The domain
clocks run free at the same increment and are moved by APB steps, so their
difference is an exact number of nanoseconds. The testbench finds the
comparison cycle from ``MON_COMPARES``, and in the middle of every period it
applies the comparison to the model (``atw_mon_model``) and compares the run,
ACTIVE, FAULT, ``MON_FAULTS``, ``MON_DIFF`` and IRQ bit 4. The sequence per
pair is: equal clocks, 10 ns beyond the threshold (the comparison after the
step is skipped, the fault rises with the last comparison of the run),
exactly at the threshold (clean, FAULT stays until written), beyond again
with a step of the other clock inside the run, a reset of the secondary
domain, ``COMPARE_ENABLE`` cleared for three periods (``MON_COMPARES`` must
not move) and set again, and back within the threshold.

1PPS is measured on domain 2, loaded 4 us before a whole second so the
offsets change sign. Every rising edge must give ``PPS_LAST`` equal to the
offset of the nanoseconds shown two cycles after the edge was driven, and
``PPS_OFFSET`` the floor of the mean of each full set, for ``PPS_AVG`` 2, 0
and 3. A step of domain 2 inside a set discards the partial set.
``PPS_EDGES`` and ``PPS_AVERAGES`` must count every edge and mean, and the
value taken must lag the pin by 12.5 ns to 25 ns of domain time.

Last, domain 0 locks to the grandmaster, ``MAX_TE`` of every domain is
cleared and the testbench measures \|domain 0 time - grandmaster time\|
every 16 cycles. ``MAX_TE(0)`` must be within 1.5 ns of that maximum after 30
locked Sync intervals, and within 3 ns after a 300 ns jump of the
grandmaster time. Domains 1 to 3 receive no samples and must read 0.

io_out
~~~~~~

The four outputs run at once: a 1PPS on domain 0 (period 10^9 ns, 2 us high)
near 1.7e9 s, 10,007 ns on domain 1 at +80 ppm, the least period (1,000 ns)
and width (25 ns) on domain 2 at -80 ppm, and 12,345 ns on domain 3 with a
start time 30 us ahead. Every rising and falling edge must be in the cycle
that the start rule gives from *T*\ :sub:`c-2`, every start time of the grid
must produce an edge, and no other edge may appear. The first start after an
alignment must be the one that the alignment rule gives for a domain time
between the event and 2,500 cycles later. Domains 1 and 2 are then held in
reset for 40 cycles, which must change nothing. Domain 1 is stepped inside a
pulse, domain 2 is stepped back by 10 us and domain 0 is loaded 40 us before
the next second, and each output must end its pulse and align again. Last,
output 3 runs with the longest period (2^34 - 1 ns) and a start time one
period and 40 us back. ``REALIGNS`` must count.

io_event
~~~~~~~~

Input 0 timestamps domain 0 with ``FILTER`` 0, input 1 domain 1 (near
1.7e9 s) with 3, input 2 domain 2 with 10, and input 3 the LocalClock with 1.
Each input receives, three times, a pulse seen by ``FILTER`` sampling edges,
a pulse between two edges, and pulses of ``FILTER`` + 1 and more edges. Only
the last two may give events. Every event must carry the time shown two
cycles after the pin was driven (the filter delay removed), with the input,
domain, LOCAL and step epoch in ``EVENT_INFO``. The LocalClock expectation is
domain 3 time plus the difference of the two in one ``SNAPSHOT``. The test
then checks the epoch after a step, four inputs raised in one cycle (they
must leave in input order), and 18 events into the 16-deep FIFO
(``EVENT_DROPS`` 2). The timestamp must lag the pin by 12.5 ns to 25 ns.

gate (DR-4)
~~~~~~~~~~~

Domain 0 is loaded near 1.7e9 s and every gate uses base time 0. The gate
cycles are the ends of both ranges of the bridge's scheduler: 31.25 us and
1 ms on ports 0 and 1 at 1 Gb/s, 250 us and 10 ms on ports 2 and 3 at
100 Mb/s. The test runs as ``gate`` at 4 ports and ``gate_large`` at 8 ports,
where ports 4 to 7 repeat the settings of ports 0 to 3. The domain is placed 80 us to 100 us before a multiple of 10 ms,
so every gate starts soon after its alignment. Each ``gate_start`` must be
high in exactly the cycle of a start time base + *n* x cycle, with
``gate_phase`` as the start rule gives it, and the first start after an
alignment must follow the alignment rule. The domain is then stepped by
+37 s and a fraction, and back by less than 10 ms, and 1.2 ms are checked
after each step. ``GATE_STARTS`` must equal the starts seen on each port.

One-step and transparent-clock tests
------------------------------------

These tests check the editor's arithmetic on every frame it changes. A
monitor follows PHY TX and MAC RX of every instance in every cycle and takes
the ``sof`` cycle, the phase drawn by the PHY adapter and the ``tod_*``
outputs of that cycle. The departure is then the egress rule applied in
LocalClock and in domain time, and the expected fields come from the
one-step part of the reference model (dv/ref/atw_ref_onestep.svh), included
in ``atw_ref_pkg``:

===================== =====================================================
Frame                 Expected fields
===================== =====================================================
Grandmaster one-step  originTimestamp is the whole nanoseconds of the domain
Sync                  departure and correctionField its fraction, exactly
Grandmaster two-step  preciseOriginTimestamp is the whole nanoseconds of the
Follow_Up             domain departure of its Sync and correctionField its
                      fraction, and the TLV fields are zero. It is checked
                      in the domains that the test registers as the
                      instance's own (``gm_domain_index``), which the relay
                      model leaves out
Relayed one-step Sync correctionField as the two-step relay puts it in its
                      Follow_Up, from the model's Sync ingress time and the
                      peer delay results in force (any of the last three),
                      and cumulativeScaledRateOffset equal to the rateRatio
One-step Pdelay_Resp  requestReceiptTimestamp is the whole nanoseconds of
                      the request's ingress time, correctionField the
                      departure minus that value
Transit frame         correctionField as the transparent-clock rule gives
                      it, with the rateRatio of the model's last three
                      accepted Syncs, then the whole frame byte for byte
                      with the UDP checksum updated by RFC 1624 and a new
                      FCS (bit 0 inverted for a frame that came with a bad
                      FCS)
===================== =====================================================

A correctionField may differ from the model by one LSB (2^-16 ns), and every
other field must be exact. The link partner sends the gPTP-capable TLV and
the message interval request TLV with oneStepReceiveCapable in every
Announce interval, and the instances send theirs with ``SIG_ENABLE``. Once the
servos are locked, a Sync of the wrong mode fails, and so does a two-step
Pdelay_Resp where the test asks for one-step responses. Transit frames carry the
source address 02-54-43-00-00-01 and are checked by their test, not by the
MAC frame check, and a transit frame that is meant to stay bad (FCS or
versionPTP) is not written to the capture.

================ =============================================================== =========================================
Test             Stimulus                                                        Pass criterion
================ =============================================================== =========================================
onestep_chain    Four instances, grandmaster model, every Sync and Pdelay_Resp   Locked within 300 Syncs, max\|TE\| at
                 one-step, oscillators within +/-100 ppm with a drift ramp       hop *n* at most *n* x 15 ns over 100
                                                                                 Syncs, at least 50 one-step Syncs and 5
                                                                                 one-step Pdelay_Resp checked per hop,
                                                                                 peer delay results equal the model
mixed_chain      As onestep_chain with a two-step grandmaster, hops 1 and 3      As onestep_chain, at least 50 relayed
                 one-step and hops 2 and 4 two-step, a one-step grandmaster      Follow_Ups checked on each two-step hop,
                 responder and a two-step partner responder                      ``NRR`` within one step of the model for
                                                                                 one-step and two-step responders
tc_transit       Instance 0 slave at about 120 ppm to the grandmaster, transit   Every edit equal to the model, EDITED and
                 frames into MAC TX of port 1 with ``TC_CFG`` 0 to 3: Sync,      CSUM_UPDATED equal to the model's count,
                 Delay_Req and Follow_Up in layer 2, IPv4 and IPv6 with 0, 1     EDIT_SKIPPED 0, at least 40 edited frames
                 and 2 tags, correctionFields whose carries cross 16-bit words,
                 zero IPv4 checksums, bad FCS, IHL 6, versionPTP 1, UDP port
                 320 and messages of no enabled domain, 1 us to 150 us residence
onestep_rollover Instance 0 grandmaster of domain 0 from 2^32 - 8 s, one-step    Every origin exact, at least 4 departures
                 on port 1 with a 40 ns TX latency, the domain stepped before    within 8 cycles before a boundary and 4
                 each Sync so that it leaves -4 to +4 cycles from a second       after it, 2 of them with ``tod`` still
                 boundary                                                        before it
tx_backpressure  Instance 0 relays a one-step grandmaster in domain 0, is        Every edit equal to the model, at least
                 grandmaster of domain 1 (two-step until the partner's domain    1000 stalled beats inside frames, 40
                 1 Signaling sets oneStepTxOper, then one-step) and passes six   relayed and 40 grandmaster Syncs, 5
                 transit rounds with ``TC_CFG`` 3 and answers the partner        Pdelay_Resp and 100 transit edits, every
                 one-step, while PHY TX ready of port 1 drops in runs of 1 to    two-step grandmaster Follow_Up equal to
                 60 cycles at 0 % to 100 %                                       the model
================ =============================================================== =========================================

These five tests have been elaborated with slang at all three sizes, and
``tx_backpressure`` passes at the default size with seed 55. The edit arithmetic of the model is
checked in the ``refmodel`` unit test against the example of RFC 1624,
section 4, against a full recount of the UDP checksum over 200 edited frames,
and against values worked by hand for the origin split, the Pdelay_Resp
fields and the rate product.

In ``tc_transit`` the link partner keeps measuring the responder of port 1
while the transit rounds fill that port, so a two-step Pdelay_Resp often
waits behind a transit frame and leaves right after it. The partner takes t4
from the arrival on the wire and t3 from the Pdelay_Resp_Follow_Up, which
carries the departure that the returned phase reports. The two agree only if
the PHY TX adapter never accepts a ``sof`` before the last frame, its
preamble and its gap have left, because the wire delays such a frame to its
free time without telling anyone. The byte credit that paces ``ready`` is
capped at two beats and draws the phase of each frame afresh, so on its own
it let a frame after another one leave up to about 28 ns early (one credit
of 16 ns and one cycle of phase), and the
partner's meanLinkDelay then grew by half of that. The adapter therefore also
holds ``ready`` low for a ``sof`` until the end of the last frame's gap falls
inside the cycle, and draws the phase after that point. A port that is idle
before the frame, as in every other peer delay exchange of the test, is not
affected. With seed 53 one of the partner's eight exchanges met a transit
burst (a turnaround of 1,613 ns against about 900 ns) and gave 103.331 ns
against the 100 ns link, which fits a t4 about 6.7 ns late. The MAC RX
check holds every ingress timestamp of the instance, t2 included, to the
model, but no check compares the t3 of a Pdelay_Resp_Follow_Up with the
adapter's departure of that frame, so a t3 fault would show only as such a
meanLinkDelay error.

edit (unit)
~~~~~~~~~~~

The unit testbench dv/unit/edit/tb_edit.sv drives ``atw_edit`` of port 0
with a body writer, the port's body memory, the builder, the TSU and the
arithmetic engine, whose other clients load the multiplier. Each local frame's
correctionField and body are written into a slot before its request is handed
to the builder, as the engines do. Every frame that leaves PHY TX is compared
byte for byte with the frame that ``atw_ref_pkg`` builds, and EDITED, CSUM_UPDATED and
EDIT_SKIPPED must equal the testbench's counts. The testbench holds one bench
at 4 ports and one at 8 ports. ``make test TEST=edit`` runs the 4-port bench
with four edits across a second boundary and 1,200 random frames.

Each bench also starts an ingress frame on the TSU with every egress frame, so
that the ingress sums meet the egress sums in the TSU's shared adder. In turn
the ingress ``sof`` comes in the cycle in which the egress ``sof`` is accepted
with domainNumber 3, 4 or 10 cycles later, or 3 or 4 cycles after it. The
bench compares ``rx_sof_ts`` in the cycle MAC RX takes it, and both message
sums, with the clocks of the ingress ``sof`` cycle, and fails when no ingress
``sof`` met an egress ``sof`` in one cycle. The editor's frames are compared as
before, so an egress sum delayed by an ingress sum would show as a wrong
originTimestamp or correctionField.

The rate unit asks the multiplier once per frame and adds the step of each
cycle in which the run grew one cycle later. The run does not grow in the
cycle in which the ``sof`` beat is accepted, and a request carries the growth
of its own cycle in its operand, so neither adds a step. The checker
``atw_edit_rate_chk``
(dv/checkers/atw_edit_chk.sv) holds one cover point per plan for each
alignment, and the testbench prints the hit counts and the nearest request on
each side of its ``sof`` at the end of every run:

====================== =================================================
Cover point            Multiplier request issued
====================== =================================================
``c_issue_before_sof`` One cycle before its frame's ``sof`` is accepted
``c_issue_at_sof``     In the cycle its frame's ``sof`` is accepted
``c_issue_after_sof``  One cycle after its frame's ``sof`` is accepted
====================== =================================================

``make test TEST=edit_rate_sof`` (``+RATE_SOF``) runs both benches through 12
rounds. Each round sweeps a PHY TX ready stall on the ``sof`` of a transit
layer-2 Sync with two VLAN tags from 0 to ``NUM_MUL`` + 8 cycles. Every Sync
follows a lead frame, which is a two-tag Sync, an IPv4 Sync, a relayed
one-step Sync or a two-tag Delay_Req or Pdelay_Req, and every fourth Sync is
followed by an untagged IPv4 Sync. The other multiplier clients request at
random or in every cycle, and in half of the rounds PHY TX ready is high in
75 % of the cycles inside frames. The test fails when ``c_issue_at_sof`` is
never hit in a bench. Seed 1 gives these figures:

======== ============== ====== ==== ===== ==================================
Bench    Frames checked Before Same After Nearest request before / after
======== ============== ====== ==== ===== ==================================
4 ports  436            0      0    0     5 / 5 cycles
8 ports  544            0      0    105   9 / 1 cycles
======== ============== ====== ==== ===== ==================================

Every frame equals the model, but the same-cycle case is not reached, so
``edit_rate_sof`` is listed in dv/known_issues.list. A transit frame issues
its request when its domainNumber beat enters the line (beat 9, 11 or 13 in
layer 2, beat 23 or later over UDP), and its ``sof`` beat is accepted 18
accepted beats after it entered at 4 ports and 22 at 8 ports. A PHY TX stall
holds the input and the line together, so it cannot move the two apart. Only
a request still waiting in the rate unit's own register can delay an issue,
and that request was issued at least 30 cycles earlier, far beyond the
``NUM_MUL`` - 1 wait. The hits of ``c_issue_after_sof`` at 8 ports come from
untagged IPv4 Syncs.

The running sum of the rate unit owes a step or the phase for one cycle when
the multiplier answer arrives in the same cycle. The rate unit adds the
departure phase four cycles after the ``sof`` beat was accepted, so the owed
phase needs an answer in exactly that cycle. After its random frames,
``make test TEST=edit`` runs a phase corner that delays the arithmetic
engine's answers to the editor by 0 to 8 cycles, as a longer arbitration wait
would (the wait bound at 8 ports is 10 cycles). At each delay it sends 18
transit layer-2 Syncs (untagged, one VLAN tag and two tags, in domains 0 to 2,
under the three multiplier loads and with PHY TX stalls in half of them). The
departure phase comes 0 to 3 cycles after the ``sof`` and is never zero, so
every phase is added. The corrections are checked against the model as for
every other frame. ``atw_edit_rate_chk`` counts the answers by the cycle after
their ``sof`` (0 to 8) and the hits of its cover point
``c_product_owes_phase`` (an answer in the cycle the phase is added), and the
test fails when that cover point is never hit. Seed 1 gives these figures at
4 ports:

================================ =====================================
Answer after its ``sof``         Answers
================================ =====================================
0 / 1 / 2 / 3 / 4 cycles         25 / 21 / 16 / 14 / 16
5 / 6 / 7 / 8 cycles             12 / 12 / 9 / 8
Before the ``sof`` left          217
In the cycle of its phase        16
================================ =====================================

Mutant rows 710 (owed step dropped) and 711 (owed phase dropped) are killed
by ``edit``. The test takes 0.57 s of simulator CPU, against 0.53 s without
the phase corner.

Responder timestamp test
------------------------

``pdelay_resp_timing`` (``make test TEST=pdelay_resp_timing``) checks every t2
and t3 that the responder sends while its Pdelay_Resp is held behind other
frames. Instance 0 runs alone, and each port has a requester model on a link
of its own (50 to 500 ns). ``RX_LAT`` and ``TX_LAT`` are drawn per port and
speed (150 to 450 ns at 1 Gb/s, 300 to 900 ns at 100 Mb/s) with a fraction of
2^-16 ns that lies off the phase grid. The test runs four phases, 1 Gb/s
two-step, 1 Gb/s one-step, 100 Mb/s two-step and 100 Mb/s one-step, and in each
phase every port runs 12 exchanges, all ports at once. ``MAC_FAIR`` is 0, so a
waiting MAC frame always goes before a local one, and ``TC_CFG`` is 1.

Every request carries a sourcePortIdentity of its own, whose portNumber is a
running tag, while its sequenceId alternates between 0 and 1 on every port.
The answer of each exchange is held by one of these, in turn:

================ ==============================================================
Hold             Stimulus
================ ==============================================================
none             Nothing else on the port
MAC frame        One data frame of 64 to 1,518 bytes on MAC TX that ends about
                 the planned hold after the answer could first leave
transit frames   A burst of transit Syncs and Delay_Reqs of domainNumber 7 in
                 layer 2, IPv4 and IPv6 that ends the same way
PHY TX stall     PHY TX ready low from up to 300 ns before the answer could
                 leave to the planned hold after it, then low in 30 % of the
                 cycles for 2 us
================ ==============================================================

The planned hold is 0 to 3 us. The PHY adapter models keep a record of every
frame while ``keep_records`` is set: the bytes, the ``sof`` cycle and phase,
the latency register in force and the true time at the reference plane. A
Pdelay_Resp is matched by its requestingPortIdentity to the ingress record of
the one request that carried that identity, and a Pdelay_Resp_Follow_Up to
the egress record of the Pdelay_Resp with the same requestingPortIdentity.
The sequenceId is not used for the matching, but both answers must carry
the sequenceId of their request. The expected times follow from the records with
the timestamp rules of the interface specification: t2 is *T* - ``RX_LAT`` -
phase x 0.78125 ns of the request record and t3 is *T* + ``TX_LAT`` + phase x
0.78125 ns of the Pdelay_Resp record. Every field must be exact:

============================== ==============================================
Frame                          Expected fields
============================== ==============================================
Pdelay_Resp, two-step          requestReceiptTimestamp the whole nanoseconds of
                               t2, correctionField the rest
Pdelay_Resp_Follow_Up          responseOriginTimestamp the whole nanoseconds of
                               t3, correctionField the rest
Pdelay_Resp, one-step          requestReceiptTimestamp the whole nanoseconds of
                               t2, correctionField t3 minus that value
============================== ==============================================

Each value of the rule must also lie within one phase step (and 0.1 ns) of the
LocalClock at the true arrival or departure, which holds the testbench's own
latency and phase bookkeeping to the simulated wire. Every request must be
answered exactly once, on its own port and with the twoStepFlag of the phase,
and no Pdelay_Resp_Follow_Up may follow a one-step answer. At the end
``RX_REQ``, ``TX_RESP``, ``SENT(0)`` and ``SENT(3)`` of every port must equal
the frames seen, ``EDITED`` the transit edits plus the one-step answers, and
``REC_MISMATCH``, ``REQ_REPEAT``, ``PHASE_LATE``, ``REC_DROP`` and
``EDIT_SKIPPED`` must read 0. Every transit frame is checked as in
``tc_transit``. The hold that an exchange reached is its turnaround (request
``eof`` to answer ``sof``) less the shortest turnaround of an unheld exchange at
the same speed, and every speed, mode and hold source must have at least one
exchange held 0 to 1, 1 to 2 and 2 to 3.5 us.

The test catches a responder timestamp taken from the wrong cycle or the wrong
frame for these reasons:

- Expected and carried times are compared exactly in 2^-16 ns, so a
  timestamp one cycle off differs by 12.5 ns, and one with the phase of
  another frame differs by a multiple of 0.78125 ns unless the two phases
  happen to be equal.
- A t3 taken when the TX request was issued, when the ``sof`` entered the
  editor or at any fixed point before PHY TX accepted the ``sof`` differs by
  the hold, which changes from 0 to 3 us between exchanges, so no constant
  latency can hide it. The latency itself is checked by the comparison with
  the true departure.
- Two frames on one port never share a ``sof`` cycle. The frame that held the
  answer, the answer before it and the follow-ups all left at least one
  shortest frame (84 byte times, 672 ns at 1 Gb/s) away, and the requests of
  the other ports arrive at times of their own, so a t2 or t3 taken from any
  other frame differs from the expected value. The message names the frame
  whose time the wrong value equals, when there is one.
- The sequenceIds repeat, so a design that paired a request and its answer
  by sequenceId alone would carry the t2 of an earlier exchange. Matching by
  the unique requestingPortIdentity keeps the testbench itself free of that
  mistake.

An early run (seed 93) started its port processes from a loop variable
outside the fork, so every process used port 3. With that fixed, the test
passes with seed 93 on the present RTL, with 48 requests answered and checked
against the adapter records on every port. Its 20 seeds of ``make regress``
passed on earlier RTL.

Robustness tests
----------------

These tests run in the top-level testbench and share the monitors of
dv/tests/robust_monitor.sv. The monitors watch the PHY streams of every
instance and the offset samples that the servo takes, so they need no
register of the design. They are started before the core reset is released,
because the first frame after a reset is handled normally and the instances
answer each other's Pdelay_Req while the later ones are still being
configured. The monitors of ``onestep_chain`` and ``mixed_chain`` start at the
same point.

Sample monitor
~~~~~~~~~~~~~~

The bound module ``atw_smp_mon`` (dv/checkers/atw_smp_mon.sv) sits on the
sample input of ``atw_servo`` and passes every sample taken (``smp_valid``
and ``smp_ready`` high) to the testbench with its instance. The testbench
compares the offset (``ATW_S_OFFSET``) with the time error of the sample's
domain at that moment, which is the domain time minus the time of the
domain's grandmaster model. A good sample lies within 50 us of it, even from
a Sync held for 10 us on the wire. Every Sync, Follow_Up and Pdelay message
that the storm spoils carries 1 ms more in its correctionField, so a sample
made from it lies 1 ms below the time error and fails the test. A sample
that fits neither band fails as well, which is how a Follow_Up paired with
the wrong Sync is caught. The monitor runs in every test of this section. In
``corpus`` it checks that no sample is taken after a frame that fails a
check.

Frame monitors
~~~~~~~~~~~~~~

=========================== ===================================================
Monitor                     Rule
=========================== ===================================================
Ingress reasons             Every frame on PHY RX is classified by
                            ``atw_rx_check`` of the reference model, per
                            instance, port and reason
Sync pairing                The good Syncs and Follow_Ups of each slave port
                            drive ``atw_sync_pairing``, which gives the
                            expected ``DISCARD_STALE`` and ``FU_NO_MATCH``
Responder pairing           Every Pdelay_Resp must carry the ingress time of
                            the request it answers, and every
                            Pdelay_Resp_Follow_Up the egress time of its own
                            Pdelay_Resp, both exactly. Every copy of a
                            repeated request is kept with its own ingress
                            time, and the answer must carry one of them. A
                            request is answered at most once. A follow-up
                            pairs only with a Pdelay_Resp of the same
                            sourcePortIdentity
Initiator progress          An exchange is complete when one good Pdelay_Resp
                            and its Pdelay_Resp_Follow_Up reach the port
Relayed pairs               A relayed Follow_Up must not carry the origin of a
                            pair that the storm spoiled
=========================== ===================================================

Tests
~~~~~

================ ============================================================ =============================================
Test             Stimulus                                                     Pass criterion
================ ============================================================ =============================================
storm            The chain test with ``HOPS`` instances, servo window 3 and   max\|TE\| at each hop in the storm at most
                 outlier gate 100 ns. After lock, 300 clean Sync intervals,   twice the clean figure of the same run,
                 then 300 intervals in which the grandmaster and the partner  both taken over 300 intervals.
                 spoil 10 % of their timing frames (FCS, truncation, a wrong  Every error counter, ``DISCARD_STALE``,
                 version, type, length, domain, sdoId or reserved field,      ``FU_NO_MATCH``, ``DISCARD_STEPS``, ``OUTLIER``
                 a duplicate with another correctionField, an Announce with   and ``MULTI_RESP`` of every port moves
                 stepsRemoved 255), hold 5 % of two-step Syncs for up to      exactly as the models give. No mis-paired
                 10 us and 5 % of two-step Pdelay_Resp for 1 to 10 us. A      time and no spoiled sample. In every window
                 held frame departs late, and its Follow_Up or                of 50 intervals each hop relays 25
                 Pdelay_Resp_Follow_Up carries the real departure time        Follow_Ups and sends 3 Announces, and each
                                                                              port completes 2 exchanges and answers 2
                                                                              requests
chain_4d         Four instances relay domains 0, 1, 20 and 21, each from its  max\|TE\| of every domain at hop *n* at most
                 own grandmaster model and oscillator (two near 1.7e9 s, two  *n* x 15 ns over 1,000 Sync intervals after
                 at an arbitrary time), 10 ns of uniform link-delay noise and lock, and at least 1,000 Follow_Ups relayed
                 MAC frames of up to 600 bytes on every port. The drift ramp  and checked against the model per domain and
                 is limited so that every oscillator stays within +/-100 ppm  hop. In every 100 intervals each domain
                 for the whole run. The Working Clock grandmasters (domains   relays at least 99 Follow_Ups at each hop
                 20 and 21) announce the ARB timescale, with ptpTimescale     and each port passes a MAC frame. After
                 clear and timeSource 0xA0                                    lock and at the end, the partner must have
                                                                              received Announces of every domain, the
                                                                              last one with the ptpTimescale flag of its
                                                                              grandmaster
holdover         The grandmaster stops sending for 25 intervals, then         Holdover with PTSF-lossSync in STATUS,
                 returns                                                      SLAVE_PORT and IRQ bit 1, the adjust kept;
                                                                              locked again with no servo step, then
                                                                              max\|TE\| at most 15 ns over 100 intervals
freq_step        Window 3, gate 100 ns, then the grandmaster frequency steps  Locked again, ``FREQ_ADJ`` moved by 90 ppm
                 by +90 ppm while locked                                      within 5 %, max\|TE\| at most 15 ns over
                                                                              50 intervals
fu_late          Five Follow_Ups sent after the next Sync                     ``FU_NO_MATCH`` moves by exactly 5, no
                                                                              sample from a wrong pair, max\|TE\| at most
                                                                              15 ns
restart_mid_pair Three times, the grandmaster drops a Follow_Up and restarts  ``DISCARD_STALE``, ``FU_TIMEOUT`` and
                 its count, so the next Sync repeats the sequenceId           ``FU_NO_MATCH`` each move by 3, and the new
                                                                              Follow_Up is neither relayed nor sampled
pdelay_repeat    Three times, a Pdelay_Req of the partner is sent again       ``REQ_REPEAT`` moves by 3, no request is
                 20 us after its answer, followed by a request with the same  answered twice, and the other port's request
                 sequenceId from another port                                 is answered
service_flood    Instance 0 relays domain 0 from the grandmaster on port 0    Every upstream pair relayed on every master
                 and is grandmaster of domain 1, with ports 1 to 3 master in  port, the Sync within 4,624 cycles of the
                 both. After 5 intervals, worse masters (priority1 250) send  upstream push and the Follow_Up within 5,107.
                 Sync, Follow_Up and Announce back to back at 1 Gb/s into     The grandmaster Syncs of each port stay on
                 ports 1 to 3, alternating domains 0 and 1. After 50          one grid of 9,766 cycles, all within a band
                 intervals the grandmaster stops while the flood runs on      of 4,603 cycles, and Announces come every
                 through both receipt timeouts                                78,125 +/- 1,228 cycles. ``RX_SYNC``,
                                                                              ``RX_FU`` and ``RX_ANNOUNCE`` of both
                                                                              domains move by the frames sent less the
                                                                              ``RX_DROP`` counts, while ``DISCARD_STALE``,
                                                                              ``FU_NO_MATCH``, the Announce discard
                                                                              counters and ``GM_INFO`` do not change. The
                                                                              Sync receipt timeout fires 29,298 to 30,354
                                                                              cycles after the last Sync push, with
                                                                              ``GM_INFO`` aged, and the Announce receipt
                                                                              timeout 234,375 to 234,420 cycles after the
                                                                              last Announce push. The limits come from
                                                                              the interface specification at 4 ports and
                                                                              4 domains (dv/ref/atw_ref_flood.svh): the
                                                                              service bounds of the sync engine, the
                                                                              grandmaster grid wait (4,202 cycles for
                                                                              domain 1) plus the egress wait less the
                                                                              shortest one (21 cycles), the TX request to
                                                                              ``sof`` latency (3 cycles to the line, then
                                                                              the line at 1 Gb/s pacing), the record push
                                                                              6 cycles after ``sof`` for the Follow_Up,
                                                                              and the Announce timeout within 41 cycles of
                                                                              the timeout plus 4 for the IRQ pin
================ ============================================================ =============================================

The registered ``storm`` line runs at ``HOPS=4`` with seed 9. For a quick
look you can shorten both phases with ``+STORM_SYNCS=n`` (rounded down to a
multiple of 50) and add ``+STORM_TRACE_CLEAN`` to trace the clean maxima as
well. A ``storm trace`` block lists every frame that the grandmaster and
partner models spoiled or held in the four intervals before the new maximum,
the servo samples of the hop in those intervals with their offset and time
error, and ``MEAN_LINK_DELAY`` and ``NRR`` of port 0. Note that the whole run
simulates 79 ms and took 85 minutes of wall time, so the wall-clock limit of
scripts/run_tests.sh must be raised (``TIMEOUT=7200``).

BMCA tests
----------

These tests run in the top-level testbench with ``AUTO`` set in domain 0,
except ``bmca_external`` and the second case of ``bmca_short_reset``. The
expected roles and grandmaster information come from the data-set comparison
of the reference model (dv/ref/atw_ref_bmca.svh). For a line of instances
the model repeats the comparison of every instance, passing each master
port's vector to its neighbour, until nothing changes. A test polls
``ROLE_STATUS``, ``GM_INFO``, ``GM_ID_LO``, ``GM_ID_HI`` and
``GM_STEPS_REMOVED`` of every instance until they match the model or the limit
passes. The Sync receipt timeout is raised to 40 Announce intervals, so the
roles follow the Announces alone and PTSF-lossSync does not demote a port
while the grandmaster moves.

================ ============================================================ =============================================
Test             Stimulus                                                     Pass criterion
================ ============================================================ =============================================
bmca_line        ``+HOPS`` instances. A grandmaster model at the head         Every instance matches the model within
                 (priority1 100), then a second one at the tail               (hops + 6) Announce intervals after each
                 (priority1 50), then the head one stops, then the tail one   change, and 15 more intervals for the
                 stops as well                                                last. ``ANN_TIMEOUT`` moves by exactly 1 on
                                                                              the first instance and 0 on the others when
                                                                              the head stops
bmca_rogue       ``STEPS_REMOVED_LIMIT`` 8. On the master port, twice, eight  ``DISCARD_STEPS``, ``DISCARD_OWN`` and
                 better Announces that fail: stepsRemoved at and above the    ``DISCARD_LOOP`` move exactly as the model
                 limit, the own clockIdentity at three places in the          qualifies them (4, 4 and 8),
                 pathTrace, the own sourcePortIdentity, and combinations.     ``RX_ANNOUNCE`` counts them with the head's
                 Then the same source sends qualified Announces for four      own within one, and the roles do not move.
                 intervals and stops                                          The qualified source takes the slave role,
                                                                              and after it stops ``ANN_TIMEOUT`` moves by
                                                                              exactly 1 and the head grandmaster returns
bmca_external    Two instances with ``AUTO`` clear. Eight ``PORT_ROLE``       ``ROLE_STATUS`` matches the model within
                 values on the second instance, then Signaling every 20000    2000 cycles. gPTP-capable is lost between
                 cycles on both with ``SIG_REQUIRED`` on the second and a     ``SIG_RECEIPT_TIMEOUT`` less one interval
                 gPTP-capable timeout of 80000 cycles. The first instance     and ``SIG_RECEIPT_TIMEOUT`` after the stop
                 stops and restarts its Signaling                             (6 us margin), the role of port 0 is then
                                                                              disabled and returns after the restart
bmca_short_reset A better grandmaster on port 1 makes it slave. Two           No read shows a slave or passive port before
                 back-to-back writes then set and clear ``DOM_RESET`` of      the next Announce is stored, and the roles
                 domain 0, or ``PORT_RESET`` of port 1, once at each of the   match the model after it
                 16 phases of the comparison sweep, and ``ROLE_STATUS`` is
                 read in the 12 accesses that follow
================ ============================================================ =============================================

The ``bmca`` unit test (``make test TEST=bmca``) repeats the grandmaster change
of ``bmca_line`` on ``atw_bmca`` alone and compares ``ROLE_STATUS`` and
``is_gm`` with ``atw_bmca_auto`` of the reference model. A grandmaster with
priority1 100 is heard on port 0, then one with priority1 50 on port 1, and
both keep sending, one after the other and in the same cycle. The roles must
match the model within two sweeps of each Announce. A pulse of
``servo_unusable`` then stands for the servo meeting the new time, and port 1
must stay slave with no port demoted. A second pulse must demote port 1, and a
following PTSF-lossSync must demote port 0 as well.

After both vectors have timed out, ``ANN_RECEIPT_TIMEOUT`` is set to 2000
cycles and both grandmasters are heard again, which moves the slave port to
port 1 and starts the excuse. Both keep sending every 500 cycles for about
3000 cycles, past the end of the excuse. A pulse of ``servo_unusable`` must
then demote port 1 (``NBR_STATUS`` 0x0002_0000) and make port 0 slave and
port 1 passive. That move is a change of grandmaster as well, so a pulse 200
cycles later is inside its excuse and must leave the roles and ``NBR_STATUS``
as they are.

The last case brings the new grandmaster in on the last port (port 3 of 4),
so its vector wins the sweep against a running best from port 0 with another
grandmasterIdentity. After a domain reset, the grandmaster with priority1 100
is heard on port 0 and one with priority1 50 on port 3, and both keep sending.
The roles must match the model with port 3 as slave, and ``GM_ID_LO`` and
``GM_ID_HI`` must read the identity of the grandmaster on port 3. The first
pulse of ``servo_unusable`` after the change must leave the roles as they are
with no port demoted. Both grandmasters are then heard twice more, 200 cycles
apart, and a second pulse must demote port 3 (``NBR_STATUS`` 0x0008_0000). The
expected roles for a demoted port come from ``atw_bmca_auto`` run without the
vector of that port, with the port passive when its vector is lower than the
one this instance would send there. Here port 0 is slave and port 3 passive.
Both vectors then time out, and ``NBR_STATUS`` must read 0.

The pulse of ``bmca_short_reset`` holds the reset for 7 cycles, less than the
sweep of 16 cycles at the default size, so the sweep can miss an entry of
the domain or port in reset. The test times each pulse from the sweep pointer
of atw_bmca_cmp, because every stored Announce holds the sweep for one cycle,
and it is left out of a netlist build for that reason. A port reset also
clears asCapable, so port 1 reads as disabled until its peer delay runs
again, and a stale role of port 1 cannot show in the port reset trials.

The second case clears ``AUTO``, configures port 0 as slave with
``ANN_RECEIPT_TIMEOUT`` 2000 and sends no Announce. After the first timeout,
the same pulse of ``DOM_RESET`` is written at each of 32 consecutive cycles,
which covers the receipt scan. Each pulse must be followed by exactly one
count of ``ANN_TIMEOUT`` and a rise of ``irq`` (IRQ bit 10) between 2000 and
2057 cycles after the setup cycle of the clearing write. The window is the
41 cycles of the receipt scan with 16 cycles for the reset and the interrupt
path. In four more rounds an Announce arrives on port 0 and the pulse follows
its ``eof`` by 1500 to 1527 cycles, so a timer that kept its deadline through
the reset would expire about 500 cycles after it.

Results
~~~~~~~

The table gives the runs of ``make test TEST=<name>`` with the seed of
dv/tests.list. ``bmca_line`` was run with ``HOPS=2`` (its line) and with
``HOPS=1``.

================ ==== ====== =====================================================
Test             Seed Result Figures
================ ==== ====== =====================================================
bmca_line        71   PASS   With ``HOPS=2`` the head grandmaster matched after
                             1.96 ms and the better one at the tail after
                             3.93 ms (limit 7.81 ms). When the head stopped the
                             model matched after 0.12 ms with ``ANN_TIMEOUT``
                             moved by 1 and 0, and with no grandmaster left
                             after 5.77 ms (limit 17.58 ms). With ``HOPS=1`` the
                             tail grandmaster matched after 1.96 ms
bmca_rogue       72   PASS   ``DISCARD_STEPS`` 6, ``DISCARD_OWN`` 4,
                             ``DISCARD_LOOP`` 6 as the model, ``RX_ANNOUNCE`` 16,
                             roles unchanged. The qualified source took port 1
                             within 0.98 ms, and 0.12 ms after the wait of four
                             intervals the head grandmaster was back with
                             ``ANN_TIMEOUT`` moved by 1
bmca_external    73   PASS   All eight ``PORT_ROLE`` values matched within 50
                             cycles. gPTP-capable lost 1001.1 us after the stop
                             (window 744.0 to 1006.0 us), ``RX_SIGNALING`` 9
bmca_short_reset 74   PASS   No slave or passive port after any of the 32 pulses
                             of the first case. Every timeout of the second case
                             came 2007 to 2022 cycles after the clearing write
                             (window 2000 to 2057), 15 s of CPU
================ ==== ====== =====================================================

Mutants
-------

The table dv/mutants/mutants.tsv holds 115 one-line faults in the RTL. They are
deliberate test bugs and never reach rtl/. Each row gives its id, the file,
the line, the kind (control or data), the test that must catch the fault, the
old and the new text, and two optional columns: a waiver or the equivalence
proof, and the origin of the row when it was carried or brought back. A row
can name several tests separated by commas (``relay,sync``), and the fault is
killed when any of them fails. Ids 8, 12, 22, 28 and 82 to 89 are not in use.

========== ================================================================
Rows       Origin
========== ================================================================
1 to 30    Drawn by scripts/mutants_draw.py, half in control logic
31 to 34   Drawn with ``scripts/mutants_draw.py --add 4``
35 to 46   Placed by hand on the TX body memory and the descriptor store
47 to 50   Drawn with ``--add 4 --unit tsu_store``
51 to 81   Placed by hand on protocol logic of units with too few rows
90 to 122  Placed by hand in the peer delay, sync, BMCA, servo and monitor
           engines
123 to 126 Rows 8, 12, 22 and 28 of the first draw, brought back
127        Placed by hand on the meanLinkDelay threshold of asCapable
========== ================================================================

Running the table
~~~~~~~~~~~~~~~~~

``make mutants`` runs every row on the builds of ``make test``. The script
scripts/mutants_schemata.py writes a copy of rtl/ into ``$(BUILD)/src/rtl``
in which the smallest balanced expression, condition or right-hand side around
each change selects between the original and the mutated text at run time, for
example::

   if ((atw_mutant == 3) ? (k != CNT_TX_SYNC) : (k == CNT_TX_SYNC)) begin

Each module that holds a row reads ``atw_mutant`` from ``+MUTANT=<id>`` and
takes 0 when the plusarg is absent, so the copy behaves as the design unless a
row is selected. A replication is wrapped together with its concatenation,
because its count can be zero at some sizes, and so is a part-select whose
index is a macro, because the macro can expand to a range. The line is found
by its text with white space ignored, at the copy nearest to the row's line
number, so formatting and edits elsewhere in the file do not lose it. When
the file no longer holds the line, the other files of the same family (for
example rtl/atw_pdelay_*.v after a split) are searched, and exactly one must
hold it. One statement can hold several rows when each change lies in its own
part of the statement (rows 93 and 127 share the asCapable condition). Rows
whose parts overlap are reported as not placed.

scripts/run_tests.sh builds every testbench from this copy, so ``make test``
and ``make mutants`` share one build of tb_top per size and one of each unit
testbench. Lint, elaboration and synthesis read rtl/ itself. Every test that
the table names must pass with the mutant off before its rows run. A pass in
``make test`` on the same binary, with the same line of dv/tests.list and no
source file changed since, is taken as this baseline (CI runs ``make test``
before ``make mutants``). Any other test is run again with ``+MUTANT=0``.
Each row then runs the binary of its test with its own id, ``JOBS`` rows at a
time, in ``$(BUILD)/mutants/run/mutant_<id>``, under a wall-clock limit of
three times the baseline run and at least 30 minutes. The floor is set by the
cycle watchdog of ``io_out``, which ends a hung run after 12 minutes on a
loaded machine although the test passes in 17 s. ``ROWS="3 17"`` selects rows
and ``MUTANTS=unit`` keeps the rows whose tests are all unit testbenches. The
runner prints one line per row with its id, unit, tests, verdict and run time.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row whose eighth column reads ``equivalent:`` must have a miter in
dv/mutants/equiv: ``row_<id>.sv`` and ``row_<id>.sby``. ``make mutants`` runs
the miter instead of the test (scripts/mutants_equiv.py, in
``$(BUILD)/mutants/equiv/row_<id>``). It writes the mutated unit from the
row's old and new text at run time, with the module renamed
``<module>_mutant``, so no mutated RTL is committed. The harness instantiates
the original as ``gold`` and the mutated copy as ``gate`` side by side on the
same inputs, assumes reset in the first cycle, and asserts in every later
cycle that each output the interface specification defines is equal, with
immediate assertions of one expression each.

The two copies start in the same state. The runner lists every register of
the unit with Yosys and follows the fan-out of the registers that the harness
names as reached by the fault (``// unequal: <register>``). Each register
outside that fan-out is tied to its twin with ``equiv_add``, and
``equiv_simple`` proves all of them equal by induction on the shared inputs
before ``equiv_remove`` merges the copies. ``equiv_status -assert`` stops the
proof when one of them cannot be proved. The registers inside the fan-out
and not named in the harness are asserted equal there, and SymbiYosys proves
them together with the outputs by k-induction at depth 3 (smtbmc with Yices),
so the proof is unbounded. The miter reads the RAM wrappers with
``ATW_RAM_FLOPS``, so the stores are flip-flop arrays, and undefined bits are
set to zero in both copies.

==== ============== ===================================== =====================================
Row  Unit           Outputs compared                      State the fault reaches
==== ============== ===================================== =====================================
1    port_rx        Every output, ``m_mac_rx_ts`` only    ``mac_ts_reg``
                    with ``m_mac_rx_valid`` and
                    ``m_mac_rx_sof``
26   tsu            Every output                          ``handle_reg``, the record store,
                                                          the drop counter and the read data
==== ============== ===================================== =====================================

The row 26 harness also proves that no frame is in flight in the TX
timestamp path until the first ``tx_sof`` after a reset, and that the two
``handle_reg`` copies are equal after it. A copy of row 1 with the sof bit
replaced by the eof bit, which is not equivalent, does not pass the same
harness (SymbiYosys reports UNKNOWN, which the runner counts as survived).

Verdicts and rules
~~~~~~~~~~~~~~~~~~

================= ============================================================
Verdict           Meaning
================= ============================================================
killed            The test fails. The line names the cause, which is a check
                  of the test, an assertion or the cycle watchdog
proved equivalent The row's miter passes
waived            The test passes, and the eighth column of the row reads
                  ``waived:`` followed by the reason the fault may stay
survived          The test passes with the fault in place, or the row's miter
                  does not pass
baseline fails    The test does not pass with ``+MUTANT=0``, so the row shows
                  nothing
not run           The row cannot be placed in the copy, its test has no line
                  in dv/tests.list, the build failed or the wall-clock limit
                  ran out. None of these is a kill
================= ============================================================

The table is committed before any run. A row leaves it only if it does not
build or its line is gone, and later draws only add rows
(``scripts/mutants_draw.py --add``). A survivor gets a new test or is proved
equivalent by a tool, and at most two rows are waived, each with a reason. The
runner stops at once when more than two rows are waived. It closes with the
count of each verdict over the rows it ran, for example::

   mutants: 113 killed, 2 proved equivalent (tool), 0 waived, 0 survived of 115 rows

followed by the wall time and the CPU time of the run. ``make mutants`` exits
with status 0 only when every row is killed, proved equivalent or waived and
no more than two are waived.

History of the table
~~~~~~~~~~~~~~~~~~~~

``git log -p dv/mutants/mutants.tsv`` shows these changes. No row has had its
old or new text rewritten.

- The change that built each test configuration once and ran every row by its
  text removed rows 8, 12, 22 and 28 and drew rows 31 to 34 with ``--add 4``,
  so four rows were in effect drawn again. Rows 8 and 28 had lost their lines
  in the rewrites of the peer delay and sync engines on the shared engine
  front end. The lines of rows 12 and 22 were still in the design. Verible
  had put the two lines of the servo window select on one line, and the
  ``count_up`` function of row 22 had moved to rtl/atw_pdelay_seq.v, where
  the runner of that time did not look. Rows 7, 16 and 19 moved from
  ``servo_acquire`` to ``io_out``, ``mon`` and ``gate`` in the same change.
- Later changes gave rows a second test and then kept only the test that
  kills each row (``relay``, ``pdelay`` and ``passthrough`` were dropped from
  eleven rows), moved row 105 from ``resets`` to ``sync`` and row 19 from
  ``gate`` to ``gate_large``, and carried rows 17 and 33 to their new lines.
- The rows of the descriptor store and of the timestamp store were numbered
  35 to 38 on their own branches, beside rows 35 to 42 of the TX body memory,
  and were numbered 43 to 46 and 47 to 50 when they were merged.
- Row 19 was waived from the change that added the waiver column until
  ``gate_large`` killed it. Rows 1, 21, 26 and 32 were marked equivalent in
  the same change, on written arguments only.
- Row 755 was waived from the change that added it until the ``bmca`` unit
  test brought a new grandmaster in on the last port.

Rows 8, 12, 22 and 28 came back as rows 123 to 126 with their original
faults. Rows 12 and 22 keep their own text, at the place it has now. Rows 8
and 28 are on the lines that now do their jobs, and the ninth column of each
row says where it came from.

==== ======== ================================ ================================ ==================
Row  First    First line                       Present line                     Killed by
==== ======== ================================ ================================ ==================
123  8        rtl/atw_pdelay.v:353, ``rec_take rtl/atw_pdelay.v:187,            ``pdelay``
              = (state_reg == S_IDLE) &&       ``.m_item_ready (1'b1)`` made    (assertion)
              rec_grant_valid`` with ``!=``    ``1'b0``
124  12       rtl/atw_servo_dom.v:133, window  rtl/atw_servo_dom.v:146, the     ``servo``
              select 3 with ``!=``             same select on one line
125  22       rtl/atw_pdelay.v:284,            rtl/atw_pdelay_init.v:178, the   ``two_responders``
              ``count_up`` with ``-``          same function
126  28       rtl/atw_sync.v:300, ``value =    rtl/atw_sync_seq.v:252,          ``sync``
              dom*NP + port`` with ``-``       ``dp_index`` of the relay
                                               entries with ``-``
==== ======== ================================ ================================ ==================

The peer delay engine now takes an item from the engine front end in every
cycle, so the idle test of row 8 is the constant ``m_item_ready`` of its front
end, and the same fault makes it 0. The fault of row 28 gives another entry to
every port but 0, so relayed Follow_Ups go missing.

Rows 1, 21, 26 and 32 no longer rest on a written argument. Rows 1 and 26 are
proved equivalent by their miters. Row 21 was not equivalent: it issues a read
strobe on the register bus in the first cycle after reset, and the register
bus checker now asserts that every ``reg_valid`` follows an accepted setup
cycle, so the ``regs`` unit test kills it. Row 32 was not equivalent either:
for a period of whole seconds the split ends one cycle early and hands the
generator 10^9 ns with one second less. The split now sits in the division
step of the shared edge datapath (rtl/atw_io_edge.v), where the row carries
the same fault, and the edge datapath checker asserts that every result has
its nanoseconds below 10^9, so ``io_out``, whose 1PPS output has a period of
1 s, kills it.

Row 127 scales the asCapable threshold by 2^15 instead of 2^16, which halves
it. The ``pdelay`` test now writes ``PD_DELAY_THRESH`` 200 ns, between its
two links of 120 and 350 ns, and then 800 ns, and compares asCapable of both
ports with the link delays of its model each time.

Results of the table
~~~~~~~~~~~~~~~~~~~~

``make mutants BUILD=<folder> JOBS=2`` of the present table, on a shared
machine and with every build made again from the schemata copy, closed
with::

   mutants: 113 killed, 2 proved equivalent (tool), 0 waived, 0 survived of 115 rows

It took 2,379 s of CPU in 36 min 30 s of wall time. The 14 builds took
1,631 s, the baselines of the 25 tests 356 s, and the 113 rows and the two
miters 392 s. The miters took 61 s (row 1) and 11 s (row 26) of wall time,
and 38 s of CPU together when run alone. In CI the builds and baselines come
from ``make test``, so only the last part counts there. Before the rows came
back, the two-core ``.ci/run`` took 313 s of CPU for 110 rows.

==== ============= ======================= ===================================
Row  Unit          Test                    Result
==== ============= ======================= ===================================
1    port_rx       miter                   proved equivalent
2    crc32_16      passthrough             killed
3    sync_regs     sync                    killed
4    sync_offset   offset                  killed
5    bmca          bmca                    killed (assertion)
6    port_tx       pdelay_flood            killed
7    io            io_out                  killed
9    count_store   pdelay_select           killed
10   clk           clk                     killed
11   edit_calc     edit                    killed (assertion)
13   tx_build      relay                   killed
14   tsu_tx        edit                    killed
15   tsu           tsu                     killed
16   mon           mon                     killed
17   servo_dom     servo                   killed
18   rx_parse      corpus                  killed
19   io            gate_large              killed
20   count_store   pdelay_select           killed
21   regs          regs                    killed (assertion)
23   port_tx       pdelay_flood            killed
24   fifo          passthrough             killed (assertion)
25   sync_offset   offset                  killed
26   tsu           miter                   proved equivalent
27   tx_build      relay                   killed (assertion)
29   clk_dom       clk                     killed
30   bmca_regs     bmca                    killed
31   pdelay_select pdelay_select           killed
32   io            io_out                  killed (assertion)
33   servo_dom     servo                   killed
34   bmca_regs     bmca                    killed
35   tx_store      relay                   killed (assertion)
36   tx_store      relay                   killed (assertion)
37   tx_stage      relay                   killed
38   tx_stage      relay                   killed (assertion)
39   tx_build      edit                    killed
40   port_tx       relay                   killed
41   pdelay_resp   pdelay                  killed
42   bmca_tx       bmca                    killed (assertion)
43   desc_store    desc                    killed (assertion)
44   desc_store    desc                    killed (assertion)
45   desc_store    desc                    killed (assertion)
46   desc_store    desc                    killed
47   tsu_store     tsu                     killed (assertion)
48   tsu_store     tsu                     killed (assertion)
49   tsu_store     tsu                     killed
50   tsu_store     tsu                     killed (assertion)
51   eng_front     sync                    killed
52   eng_front     sync                    killed
53   eng_front     sync                    killed (cycle watchdog)
54   ptp           passthrough             killed
55   ptp           pdelay_resp_timing      killed
56   ptp           pdelay_resp_timing      killed (assertion)
57   port          passthrough             killed
58   edit          edit                    killed
59   edit          edit                    killed
60   edit          edit                    killed
61   edit          edit                    killed
62   edit_calc     edit                    killed
63   edit_calc     edit                    killed
64   edit_rate     edit                    killed
65   rx_parse      corpus                  killed
66   rx_parse      corpus                  killed
67   rx_parse      corpus                  killed (assertion)
68   trace         trace                   killed
69   trace         trace                   killed (assertion)
70   arith         arith                   killed
71   arith         arith                   killed
72   rr_arb        wrap                    killed
73   fifo          wrap                    killed
74   clk_dom       clk                     killed
75   io            io_event                killed
76   regs          regs                    killed
77   tsu_tx        tsu                     killed
78   tx_build      edit                    killed
79   port_rx       corpus                  killed
80   trace         trace                   killed (assertion)
81   clk           clk                     killed
90   pdelay_init   two_responders          killed
91   pdelay_init   two_responders          killed
92   pdelay_init   two_responders          killed
93   pdelay_init   two_responders          killed
94   pdelay_seq    pdelay_outlier          killed
95   pdelay_resp   pdelay_resp_timing      killed
96   pdelay_store  pdelay_outlier          killed
97   pdelay_calc   pdelay_outlier          killed
98   sync_seq      sync                    killed
99   sync_seq      sync                    killed
100  sync_seq      sync                    killed
101  sync_calc     sync                    killed
102  sync_calc     sync                    killed
103  sync_calc     sync                    killed
104  sync_relay    sync                    killed
105  sync_seq      sync                    killed
106  sync_calc     sync                    killed
107  bmca_qual     bmca                    killed
108  bmca_qual     bmca                    killed
109  bmca_qual     bmca                    killed
110  bmca_cmp      bmca                    killed
111  bmca_rx       bmca                    killed
112  bmca_cmp      bmca                    killed
113  bmca_tx       bmca                    killed
114  servo         servo                   killed
115  servo         servo                   killed
116  servo_dom     servo                   killed
117  servo         servo                   killed (assertion)
118  mon           mon                     killed
119  mon           mon                     killed
120  servo         servo                   killed
121  sync_seq      sync                    killed
122  servo_dom     servo                   killed
123  pdelay        pdelay                  killed (assertion)
124  servo_dom     servo                   killed
125  pdelay_init   two_responders          killed
126  sync_seq      sync                    killed
127  pdelay_init   pdelay                  killed
780  eng_front     service_flood           killed (assertion)
781  eng_front     service_flood           killed
782  trace         trace                   killed (assertion)
783  desc_store    desc                    killed (assertion)
784  port_tx       relay                   killed (assertion)
785  tx_store      relay                   killed (assertion)
==== ============= ======================= ===================================

Rows 780 to 785 check the record landing buffer and the grants chosen a cycle
ahead. They and the rows carried with those changes (5, 6, 23, 35, 36, 40, 43
to 46, 51 to 53, 57, 68, 69, 80, 123 and 505) were run with ``make mutants
ROWS=...`` on that RTL, and every one was killed. Rows 780 and 781 survive
``relay`` and the ``sync`` unit test, whose records never fill the buffer.

Earlier runs
~~~~~~~~~~~~

The first complete run of ``make mutants`` had one test per row. Its baseline
passed for all 10 tests, 13 rows were killed and 16 survived, and row 7 ran
into the wall-clock limit, which was 10 minutes then. Run again by hand, row 7
ended at the cycle watchdog of ``io_out`` after 709 s. Each survivor was then
run again from the same schemata binaries with its id and another test, and
the table named that test as well. Because the first test had let each of
these faults survive, every such row now names only the second test, the one
that killed it, so ``relay``, ``pdelay`` and ``passthrough`` no longer run
for those rows. Rows 13 and 27, which only ``relay`` kills, stay on it.

Rows 90 to 122 were chosen by hand in the peer delay, sync, BMCA, servo and
monitor engines: sequenceId and sourcePortIdentity matches, off-by-one limits
of lost and multiple responses, the neighborRateRatio window, correction and
rateRatio operands, epoch checks, the data-set comparison order,
stepsRemoved, pathTrace, the step threshold and clamp of the servo and the
persistence and threshold of the monitor. Each names the cheapest test that
kills it, and together they take about 90 s of CPU.

Rows 35 to 46 were placed by hand on the lines of the TX body memory and the
descriptor store when those were added, each with an operator of the drawing
script's list, rather than drawn by ``scripts/mutants_draw.py``. Rows 47 to
50 were drawn from rtl/atw_tsu_store.v alone with
``scripts/mutants_draw.py --add 4 --unit tsu_store`` when the store was added,
and ``make mutants ROWS="47 48 49 50"`` killed all four. Row 48 (a fetch
allowed in a push cycle) survived the first version of the tsu test, which
never took a record in the push cycle of another, so the test gained that
step.

Rows 51 to 81 were also placed by hand, on lines of protocol logic in the
units that had fewer rows than one per 250 lines of RTL: the engine front
end, the top level and the port, the editor, the parser, the PathTrace store,
the arithmetic engine, the wrappers, the clocks, the timing I/O, the global
registers, the TSU and the frame builder. Each is a fault a designer could
make, for example a VLAN tag limit or a PTP offset behind IPv4 off by one, an
inverted FCS check, a swapped link delay select, a transposed class and port
index, a minorSdoId compared with the domainNumber byte, a message length
equal to the minimum taken as too short, a portNumber counted from 0, or a
descriptor read with a stale port epoch passed on to the engine. Each row
names the cheapest test that kills it. Row 51 survived the first version of
the sync test, in which no descriptor was ever read as stale, so the test
gained the stale Syncs described under sync (unit). The corpus rows at first
failed for the wrong reason, because the runner did not pass ``+ROOT`` and the
corpus file was not found from a build folder outside the checkout. The
runner now passes it, and the corpus test now ends a run at its first error
under ``+STOP_ON_ERROR``. ``make mutants ROWS="51 52 ... 81"`` then killed all
31 rows.

Rows 9 and 20 were written on the flop counters of rtl/atw_pdelay_regs.v
(increment index and saturating add). Those counters moved into
rtl/atw_count_store.v, and the rows now sit on the store's lines that do the
same job. Rows 601 to 611 were placed by hand on the store: the flusher held
during a read (601), the forwarding of a sum still on its way to the memory
(602), the zero flag set by a clear (603), at reset (604) and used by the
flush (605), the pending count restarted at a visit (606) and at a clear
(607), the pending width of a narrow (608) and of a wide counter (609), the
read answered with the memory word alone (610) and the clear of a counter in
flops (611). Each names ``regs``. ``make mutants ROWS="3 30 34 76 601 602 ...
611"`` killed all 15 rows, each of 601 to 611 by an assertion of the bound
checker: 601 by a pending count overflow, the others by a read that differs
from the shadow count. With the 80-counter unit in the regs test,
``make mutants ROWS="601 602 ... 611"`` killed all 11 rows again in the same
way, 605 and 607 first in the 80-counter store.

Row 19 changes the gate index of a register access only at 8 ports, where
the index is 4 bits wide, and the copy equals the design at 2 and 4 ports. It
was waived while no gate test ran at 8 ports. ``gate_large`` kills it, also
in the run above, because its first gate has no first start after its
alignment, so the row needs no waiver.

Row 32 moved with the split of a period into seconds and nanoseconds, which
the shared edge-time datapath of the timing I/O now does for every sum as a
division by 10^9 in steps. The fault no longer has an equivalent form there:
a sum of exactly 10^9 ns keeps 10^9 in the nanoseconds, which the bound
checker of the datapath rejects. Rows 701 to 704 are faults in the visiting
order and the wait of that datapath: the engine slot wrapping to slot 1, so
that periodic output 0 is never visited (701), an output asking for its next
edge only once its present one has passed (702), the alignment engine taking
a generator's slot (703) and the engine's slot reading the operands of
generator 0 (704). ``make mutants ROWS="7 19 32 75 701 702 703 704"`` killed
all eight: row 19 with ``gate_large``, row 75 with ``io_event`` and the others
with ``io_out``, rows 32 and 701 by the bound checker of the datapath.

Rows 705 to 708 are faults in the visiting order and the
wait of the shared step and slew unit of the clocks: slots visited two at a
time (705), a waiting time command taken before its slot (706), a slew step
of half the amount left over four cycles (707) and a visit written over a slew
command of its read cycle (708). ``make mutants ROWS="10 29 74 81 705 706 707
708"`` killed all eight with the ``clk`` unit test, rows 705 and 707 by the
bound checker of the unit.

Rows 110 and 112 moved when the BMCA comparison became one datapath that
visits each port and domain in turn, and rows 42, 111 and 113 moved with the
shared receive and interval logic. Each sits on the line that now does the same
job. Rows 750 to 754 are faults in the visiting of that datapath: a descriptor
writing its receipt state to the scanner's port (750), every port of a domain
written to the slot of port 0 (751), the comparison reading the entries of
domain 0 for every domain (752), the result of a sweep written to every
domain (753) and the Announce interval of domain 0 read for every domain
(754). ``make mutants ROWS="5 30 34 42 107 108 109 110 111 112 113 750 751 752
753 754"`` killed all sixteen with the ``bmca`` unit test.

Row 755 takes the grandmaster change of a closing sweep from the running best
when the vector of the last port wins. The close compares both candidates
with the own identity and the recorded grandmaster in parallel, and this row
selects the wrong one. With the fault, the sweep in which port 3 first wins
notes no change, and every later sweep notes one, because the running best of
ports 0 to 2 still holds the old grandmaster. The excuse is then armed again
after each PTSF-unusable. The last case of the ``bmca`` unit test brings the
new grandmaster in on port 3, and its second pulse of ``servo_unusable`` must
demote that port. ``make mutants ROWS="755"`` killed row 755 at that check,
and the run of the sixteen rows above, repeated with the new case, killed all
sixteen again.

Gate-level simulation
---------------------

``make gate`` synthesizes the small build (2 ports, 1 domain, FIFO depth 8)
for IHP SG13G2 and simulates its netlist. Synthesis runs the same Yosys step
of OpenROAD-flow-scripts as ``make synth``, with syn/config_small.mk, which
includes syn/config.mk, passes the three sizes to the top as
``VERILOG_TOP_PARAMS`` and lists the SRAM macros that the RAM wrappers choose
at this size (single-port 512, 256 and 64 x 64, two-port 256 and 64 x 32).
The flow output is kept in ``$(BUILD)/gate/synth``, and no layout is run.
scripts/run_gate.sh then runs the simulations below on
``1_2_yosys.v``. The SRAM macros are the models of dv/models in both.

============================ ==================================================
Run                          Pass criterion
============================ ==================================================
``gate_reset`` (Icarus)      dv/gate/tb_gate_reset.v holds ``rst_n`` low for
                             8 cycles from unknown flip-flop and macro state
                             while the neighbours send, as described below,
                             then checks every cycle after release until its
                             register reads end (at least 256 cycles). The
                             control outputs must be 0 or 1. These are
                             ``valid``, ``sof`` and ``eof`` of MAC RX and PHY
                             TX, ``s_mac_tx_ready``, ``s_apb_pready``,
                             ``s_apb_pslverr``, ``irq``, ``periodic_out`` and
                             ``gate_start``. MAC RX must stay idle until the
                             first frame that starts after release, and must
                             repeat that frame beat for beat 6 cycles after
                             PHY RX, with a known ``m_mac_rx_ts``. PHY TX must
                             stay idle. The MAC TX tail must be taken up to
                             its ``eof``, and ``HEADLESS_DROP`` of each port
                             must equal the tail beats taken after release.
                             ID and PARAMS must read ``0x41545750`` and
                             ``0x00000812``
``gate_reset_min`` (Icarus)  The same check with the shortest power-up reset,
                             4 cycles (``+RESET_CYCLES=4``)
``gate_reset_unreset``       The same simulation without a reset
(Icarus)                     (``+RESET_CYCLES=0``) must fail and name an
                             unknown output bit, to show that the check can
                             fail
``gate_passthrough``         The ``passthrough`` test of tb_top at the size
(Verilator)                  of ``passthrough_small`` ends with ``TEST
                             PASSED``
============================ ==================================================

The check starts the streams inside frames, as for a bridge that powers up
while its neighbours send. Every port runs at 1 Gb/s with ``port_link_up``
and ``m_phy_tx_ready`` high. Cycle 0 is the first clock cycle.

============ ===================================================================
Stream       Traffic
============ ===================================================================
PHY RX       From cycle 0, beats of a frame whose ``sof`` came before (``sof``
             and ``eof`` low), through the reset and for 20 cycles after
             release on port 0 and 43 on port 1, then its ``eof`` beat. After
             12 idle cycles, one whole frame of 64 bytes on port 0 and 63
             bytes on port 1 (any bytes, the last beat ``odd`` on port 1)
MAC TX       From cycle 0, beats of a frame without its ``sof``, through the
             reset. The first beat offered 30 or more cycles after release
             is the ``eof`` beat, and every beat waits for ``s_mac_tx_ready``
============ ===================================================================

The expected behaviour comes from the section on resets of the interface
specification. A core reset holds every port in reset, so the MAC TX tail is
accepted and dropped as after a port reset and counts in ``HEADLESS_DROP``.
The rest of the PHY RX frame that is open when the reset begins is not passed
to MAC RX, and no message is sent before ``CLOCK_ID`` is written.

Icarus reads the cells from the PDK Verilog models with ``-gno-specify``, so
every flip-flop starts at X. A failing bit is reported with a ``FAILED`` line
that names the port, the bit and the cycle after release, and a MAC RX or PHY
TX beat against the rules with a line that gives the beat, its cycle and the
expected PHY RX beat. The run closes with a line per port that counts the
repeated beats and the cycles in which MAC RX or PHY TX showed a beat or an
unknown ``valid`` where none was due, and a line per control output that was
unknown. The other data outputs are not checked, because a never-written
macro word reads as X by design.

Verilator cannot read the PDK cell models, so dv/gate/flatten.tcl reads the
cell functions from the typical Liberty file (``read_liberty
-ignore_miss_func``, which drops only the clock-gate cells), flattens the
netlist and writes it as plain logic. Yosys stops if a cell of the netlist
has no function. The build defines ``ATW_TB_GATE``, which instantiates
``atw_ptp`` without parameters and leaves out the three tests that probe design
internals (``one_step_sync``, ``reset_sweep`` and ``bmca_short_reset``),
and it reads dv/gate/files.f, which holds the testbench without
the bound checkers of dv/checkers (they bind into RTL modules that a netlist
does not have). Only the headers of rtl/ are on the include path, and the
build fails if an RTL file was read. The run starts from random flip-flop
values (``+verilator+rand+reset+2``), and tb_top checks PARAMS against its
own size when it configures the instance.

``GATE_TEST=<name>`` runs another test of the small tb_top build, and
``SEED=<n>`` another seed. The target is not part of CI, because of its cost.
The figures below were taken with JOBS=2 on a shared machine under heavy load,
for a netlist of 438,302 standard cells, 43,769 flip-flops and 28 SRAM macros.
That netlist is of the RTL before the engine records, counters, shared
datapaths and register bus of the release form. A netlist of 413,833 cells
passed ``passthrough`` (Verilator build 1,157 s and 4.9 GB, run 31 s). On the
present RTL (commit a05d441, 412,191 cells and 7.42 mm2) every run of the
table passed, with a Verilator build of 1,376 s and 4.8 GB. On commit 5c4e93a
(410,871 cells) it passed as well, with a build of 946 s and a
``passthrough`` run of 28 s.

============================ ============== ================ ===========
Step                         Wall (s)       CPU (s)          Peak memory
============================ ============== ================ ===========
Yosys synthesis              582            505              2.4 GB
Icarus build                 30 to 44       25 to 38         4.3 GB
Icarus reset check, each run 27 to 41       26 to 39         1.5 GB
Yosys flatten                139 to 154     125 to 137       4.2 GB
Verilator build              882 to 1,378   1,298 to 1,502   5.1 GB
``passthrough`` run          33 to 39       33 to 38         30 MB
============================ ============== ================ ===========

In the slower Verilator build, 387 s went to Verilator itself and 957 s to
compiling 203 MB of C++. The same testbench on the RTL runs ``passthrough_small`` in
about 8 s of CPU. The ``relay`` test with seed 3 (the line ``relay_small``)
also passed on the same netlist build, in 328 s of wall time and 282 s of
CPU, against 57 to 79 s of CPU on the RTL.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the units whose invariants a simulation
reaches only by chance. Each unit has a harness in dv/formal
(``<unit>_fv.sv``) that instantiates it at a small size, drives every input
freely under the assumptions the interface specification places on it, and
checks immediate assertions. The FIFO and timestamp store harnesses share
their count and order checks (atw_queue_fv.sv). The file ``<unit>.sby`` lists
the sizes as tasks, and the files in dv/formal/long run only with ``make
formal-long``, which is not in CI. Yosys reads the harness with read_slang,
and undefined bits (for example an out-of-range part-select) are replaced by
free values, which can only make a proof harder. scripts/run_formal.sh runs
every task of every file, ``JOBS`` at a time, with its folder and log in
``$(BUILD)/formal``. A task passes only when SymbiYosys reports PASS. FAIL,
UNKNOWN (an induction that did not close), ERROR or a missing status fail the
target, unless the task is listed in dv/known_issues.list as
``formal_<unit>_<task>``.

Every proof in the table below is unbounded. Where a proof runs by
k-induction, the harness also asserts the invariants that make it inductive
(for example the divider state against the harness's count of cycles since
acceptance), and these are proved with the rest. Every property of the first
six units is also written as concurrent SVA in the unit's bound checker in
dv/checkers, so it runs in every Verilator test, except the editor's beat
order, which its proof adds. The stores, the TSU and the front end share part
of their properties with their bound checkers, and the cycle bounds of the
front end are only in the proof.

============== ====================================================== =================== ===========
Unit           Properties                                             Sizes (tasks)       Engine
============== ====================================================== =================== ===========
atw_rr_arb     At most one grant, a grant only to a requester,        N = 2, 3, 7         abc pdr
               ``grant_valid`` and ``grant_index`` consistent, a
               held request passed over by at most N - 1 grants
atw_arith      Grants one-hot and only to a requester, nothing        3 and 7 multiply    smtbmc
               accepted in reset, every multiply answered exactly     clients, 2 and 3    yices,
               once on its own client's bit 4 cycles after            divide clients      induction
               acceptance with its own tag, every divide answered                         depth 4
               exactly once 51 cycles after acceptance with its own
               tag and none accepted while one runs, every client
               accepted within ``NUM_MUL`` - 1 or ``NUM_DIV`` x 51
               cycles
atw_clk_dom    Nanoseconds below 10^9, time rising every cycle        one domain with     smtbmc
               unless the step epoch moves (or the seconds wrap at    the shared step     yices,
               2^48), ``stepped`` exactly with the epoch change, the  and slew unit       induction
               increment equal to ``INC`` + ``ADJ`` + the held slew   (two slots)         depth 5
               step, every slew step chosen at most ``SLEW_RATE``
               forward and the smaller of ``SLEW_RATE`` and half of
               ``INC`` back (as read in the slot) with the amount
               left reduced by exactly the steps of the visit
atw_clk        LocalClock nanoseconds below 10^9 and never falling,   two domains         smtbmc
               domain nanoseconds below 10^9, time-of-day outputs                         yices,
               equal to the broadcast, the step event exactly when                        induction
               an epoch moves                                                             depth 3
atw_edit       No idle cycle inside a PHY TX frame, ``sof`` exactly   2 ports, 1 domain   smtbmc
               on the first beat of each frame, every PHY TX frame                        bitwuzla,
               as long as its MAC TX frame, every beat leaving in                         induction
               order with its own ``sof`` and ``eof``, the beat that                      depth 2
               a port reset makes last offered with ``eof`` and
               ``err``, with port resets
atw_fifo       ``s_ready`` low when full, in reset and during         depth 4 and 5,      abc pdr
               ``clear``, ``m_valid`` exactly when not empty, level   width 4 on flops,
               equal to an independent count, and order: a freely     depth 4, width
               chosen entry leaves unchanged after exactly the        1,025 on RAM
               entries pushed before it                               (ram_d4)
atw_desc_store Room and ``desc_valid`` of each class equal to an      8 slots, 2 per      smtbmc
               independent count that never passes the class depth,   class, 3, 4 and 2   bitwuzla,
               an open accepted only when asked with no slot open or  words of 2 bits     induction
               in the cycle of a close, and always found while the    (small, data), and  depth 2
               queued slots, two under read and one under write       the product sizes
               leave one free (always at the product sizes), grants   without the data
               one-hot and only to a requesting class with a          checks (product
               descriptor while the read port is idle and no port     slots, ``make
               reset, the words of each read on consecutive cycles    formal-long``)
               with ``last`` and ``drop`` on the last, every slot in
               exactly one place (free, queued, under write, under
               read), no write to a slot under read, a slot freed
               only in the cycle after its last word, by a close
               that does not queue it or by a port reset when it is
               not under read, and order: a freely chosen
               descriptor keeps its slot from its open, is granted
               after exactly the descriptors of its class queued
               before it, and every word of it is read out equal to
               the last word written at that index, and its word 0,
               and no other word, comes out flagged exactly when
               its domain stepped from its open cycle on or was
               reset from the cycle after, up to the grant (2
               domains)
atw_tx_store   Every used slot owned by exactly one line or the       2 engines, 3 lines, abc pdr
               builder, a body opens only a free slot and one is      4 slots of 4 words
               always found, every word written into the slot of its  of 2 bits (slots,
               own line and never into a held slot or one that        data)
               another line owns, and every word that the builder
               reads from the slot it holds equal to the word written
               for that request
atw_tsu_store  ``s_ready`` exactly when not full and not clearing,    depth 4 and 5,      abc pdr
               level equal to an independent count of commits, the    width 4
               head shown in the cycle after any cycle without a
               write or commit, and order: a freely chosen entry
               leaves unchanged after exactly the entries committed
               before it, each the data of its last write
atw_tsu        A two-step record written exactly for a frame whose    record store depth  abc pdr
               accepted ``sof`` came with ``tx_rec_req``, whose       2 and 3, 2 domains
               phase strobe came in time, which met no port reset up  (d2, d3)
               to the write, whose handle names an engine and which
               found room, seven cycles after its ``sof``, and
               committed exactly when that frame's ``eof`` comes
               without ``err`` and outside port reset. The record
               carries that ``sof``'s handle, sequenceId and domain
               epoch and the port epoch of the write cycle, and
               reaches the engine its handle names unchanged and in
               order
atw_eng_front  Every requesting class taken within R cycles, every    three sets, see     abc pdr
               waiting descriptor of a port within NUM_PORTS x R      below
               cycles and every waiting record popped within
               NUM_PORTS x R + 1 cycles, R as the engine front end
               section of the interface specification states it.
               The landing buffer never takes a record when full,
               every popped record reaches the engine once and in
               order, and a freely chosen pop reaches the engine
               with its data, marked stale exactly when its port
               was reset between its pop and its load
============== ====================================================== =================== ===========

The arithmetic engine's data path is not in the cone of any of these
properties, so Yosys removes it and the multiplier and divider results are
not proved. Those results are compared with the reference model in the
``arith`` and ``edit`` unit tests. The harnesses rest on these assumptions:

- Every client holds ``valid`` and its tag until ``ready`` (the arithmetic
  engine section), and MAC TX presents a beat in every cycle from ``sof`` to
  ``eof``, held until ready, with ``sof`` on the first beat only.
- No arithmetic client raises ``valid`` in the first cycle after core reset,
  because every client request comes from a reset register. The task
  ``mul3_exit`` drops that assumption in a bounded run of 8 cycles, in which
  a request raised in the first cycle after reset is accepted within the
  longest wait of ``NUM_MUL`` - 1 = 2 cycles.
- ``INC_NS`` is written with 2 or more for the domain clock. Below 2 ns the
  frequency adjust (up to 0.5 ns) and a backward slew (up to 1 ns) can exceed
  the increment, which then wraps and moves the clock forward by about 64 ns.
- The parser offers only the three descriptor classes.
- No other ``sof`` is accepted on PHY TX in the 6 cycles after a ``sof``
  with ``tx_rec_req``. Only locally built frames ask for a record, and they
  are padded to 64 bytes, so the next ``sof`` comes at least 32 beats later.
  With the next ``sof`` allowed 4 cycles after it the TSU proof fails,
  because the record is pushed with the handle of the next frame.
- Engines write each body from word 0 in index order, at most one body per
  line, with the last word flagged. The builder takes a line only while it
  holds no slot (or in its ``build_done`` cycle), takes or drops only a line
  whose body is complete or that has none, never both in one cycle, and reads
  only the slot it holds.
- An engine holds ``desc_req`` until the grant or until its class empties
  (descriptor store).
- The descriptor store of a port grants the front end only while the front
  end requests that port, a descriptor waits and no read of that port is in
  progress. It grants within *W* cycles of the request and then sends *N*
  words on consecutive cycles, with ``drop`` only on the last. The engine
  takes an item at most *J* cycles after it took the one before. Records,
  descriptors and work requests are otherwise free, and each bound is checked
  only while its request is held.

The front end is proved for three sets of (NUM_PORTS, NUM_WORK, *N*, *W*,
*J*): (2, 1, 2, 1, 3), (2, 1, 3, 2, 1) and (3, 3, 2, 1, 2), so *F* is 5, 7
and 5 cycles and *R* is 14, 10 and 15 cycles. The second has the shape of the
pdelay engine, whose *F* is many times its *J*. With *R* lowered by one cycle
the first set still passes, so the bound is not tight at that size.

The descriptor store and the TX body memory take their sizes from
atw_defs.vh, not from parameters. Their .sby files define ``ATW_DEFS_VH`` on
the read_slang command line, so that the shared file is skipped, and set the
few definitions that the unit reads to the sizes of the table. The sizes keep
what the product relies on: every offer with room finds a free slot in the
descriptor store, which the proof checks, and the TX body memory has one slot
per line and one for the builder.

The descriptor store's slot properties are also proved at the product sizes
of rtl/atw_defs.vh (16 slots, 4 per class, 7, 10 and 5 words of 64 bits) by
``make formal-long``, task ``atw_desc_store_product_slots``. The data checks
are left out there, so the RAM leaves the cone and the flop path of its
wrapper is read. The induction closes at depth 2 with bitwuzla in 542 s of
CPU with the epoch flags (123 s before them), which is more than CI has room
for. Yices did not finish the
induction step in 10 minutes and abc pdr had not finished after 7 minutes.
The data checks are proved only at the small size. Every data bit is moved alike and
never steers the control, so the word width does not matter to them. They
depend on the word counts and the stride only through the word address
{slot, word}. The small size has a class that fills its stride (4 words of 4)
and two that leave part of it unused (3 and 2), and at the product every
class leaves part of its stride of 16 unused (7, 10 and 5). This is an
argument, not a proof. ``make formal-long`` also runs the data checks at the
product's slot, class, word and stride sizes with words of 2 bits (task
``atw_desc_store_product_data``, on a one-row model of the 256-row macro,
atw_sram_2p_256x32_fv.v). Its base case passes, but the induction step did
not finish in 15 minutes of wall time with bitwuzla, twice, on the loaded
machine of the table below, so the task ends in TIMEOUT and is listed as a
known issue.

The RAM wrappers are read with a model behind them. The timestamp store uses
the flop path of its wrapper (``ATW_RAM_FLOPS``). The descriptor store, the TX
body memory and the FIFO's RAM variant use the macro path of ``atw_ram_2p``,
with the write hold and the read forwarding of the product, over a model of
the 64 x 32 SRAM macro in dv/formal. For the two stores the model
(atw_sram_2p_64x32_fv.v) stores one row, which the harness chooses freely and
holds, so the data checks cover every word of every slot. For the FIFO the
model (atw_sram_2p_64x32_rows_fv.v) stores rows 0 to 7. Both models return a
free value for a row that they do not store and for a read of a row that port
A writes in the same cycle, where the macro output is undefined. The
descriptor store's ``data`` task also asserts that the watched row and the
wrapper's held write agree with the last word written to that row, which
makes its induction close.

The FIFO's RAM variant needs more than 4,096 bits, so the task ``ram_d4``
runs it at depth 4 with words of 1,025 bits and compares only bits 0 and
1,024 of the chosen entry. The FIFO moves every bit alike, and the other bits
leave the cone of the proof.

The TSU proof runs ``atw_tsu`` whole, with the record store on the flop path
of its RAM wrapper. Its harness follows the last accepted ``sof`` with its
request fields, the phase strobes of its window and any port reset, and
expects the write seven cycles after the ``sof``, as the timestamp capture
section of the interface specification states. It then holds the written
record until the next ``eof`` and expects the commit exactly when that
``eof`` comes without ``err`` and outside port reset, so no engine sees the
record of a frame cut by ``err`` or by a port reset. The only assumption on
the PHY TX stream is that a frame asking for a record has neither its
``eof`` nor the next ``sof`` within its capture window, which holds because
a locally built frame is at least 32 beats long. Any other ``eof``, with or
without ``err``, may come in any cycle.

The editor proof compares frame lengths modulo 2^16 beats, far above the
longest Ethernet frame. Its induction closes at depth 2 with invariants that
tie the line to the harness: the beats in flight equal the valid beats of the
line (at most its depth of 18), the editor's input frame, PHY frame, abort
and plan count registers equal their harness counterparts, a valid beat
without ``eof`` is followed in the line by one without ``sof``, the beats
between ``eof`` beats equal the lengths of the frames still in the line, and
the chosen beat sits at the place its count gives.

Each new proof was run on a copy of the RTL with one planted fault, and every
run failed:

============== ======================================================== ================
Task           Fault                                                    Result
============== ======================================================== ================
desc_store     A slot is freed with the first word of its read          Step 5 (bounded
                                                                        run of 16)
desc_store     A finished write goes to the head of its queue, not      Step 7 (bounded
               the tail                                                 run of 16)
desc_store     The staged descriptor is not shifted, so every word is   Step 3 (bounded
data           written as word 0                                        run of 16, small
                                                                        passes)
tx_store       A take leaves its line open                              Step 3
tx_store data  The last word of a body is not written                   Step 4 (slots
                                                                        passes)
tsu_store      A pop fetches the same entry again                       Step 5
eng_front      The class arbiter does not move on past a descriptor     Step 17
fifo ram_d4    The RAM wrapper does not forward a held write            Step 7
fifo ram_d4    The RAM is read at the write pointer                     Step 9
tsu d2         A record is pushed after a late phase (the PHASE_LATE    Step 7
               drop removed)
tsu d2         Bit 0 of the record's handle is inverted when bit 3 of   Step 7
               the sequenceId is set
tsu d2         A pop of the record store fetches the same entry again   Step 16
edit framing   Stage 3 of the line also takes a valid beat from stage 1 Step 4 (bounded
                                                                        run of 12)
edit framing   The ``eof`` of a one-beat frame is lost at the output    Step 19 (bounded
               stage                                                    run of 24, the
                                                                        proof undecided)
============== ======================================================== ================

The three descriptor store faults leave the induction undecided at depth 2,
and a bounded run from reset finds the failure. In the third it is the
harness invariant on the staged words that fails first, and with that
invariant removed the word read out fails in step 6.

``make formal`` runs 25 tasks and took 181 s of CPU (user and system) with
JOBS=2, and 165 s of wall time on a machine shared with other runs (load
average about 22 on 8 cores). The longest task, ``atw_eng_front_p3w3``, took
84 s of wall time in that run. The 23 tasks before the TSU and editor length
proofs took 127 s of CPU in an earlier run on the same machine under a lighter
load, so the new and changed tasks add about 54 s. ``make formal-long`` runs 2
tasks and took 15 minutes of wall time with JOBS=2, bound by the timeout of
its data task.

With the record landing buffer of the engine front end and the grants chosen
a cycle ahead, ``make formal`` passed all 25 tasks with JOBS=2 in 342 s of
wall time on a machine that ran two test builds at once, and the process times
that SymbiYosys reports add up to 259 s. ``atw_eng_front_p3w3`` took 231 s of
wall time and 94 s of process time. With the landing buffer's room check
removed (mutant row 780) or a record kept in the tail slot when it belongs at
the head (row 781), ``atw_eng_front_p2w1`` fails at step 6 or 7.

============================== ======= ============ ======== ========
Task                           Result  Mode         CPU (s)  Wall (s)
============================== ======= ============ ======== ========
atw_tsu_d2                     PASS    prove, pdr   6        10
atw_tsu_d3                     PASS    prove, pdr   20       31
atw_edit_framing               PASS    prove, k = 2 18       29
atw_desc_store_product_slots   PASS    prove, k = 2 542      541
atw_desc_store_product_data    TIMEOUT prove, k = 2 unknown  901
============================== ======= ============ ======== ========

The CPU time is user and system time of each task run alone, and the wall
time is that of the ``make formal`` and ``make formal-long`` runs above, on a
machine with a load average of 12 to 24 on 8 cores. The solver of the data
task is stopped by the timeout, and its CPU time was not recorded.

Results on the current design
-----------------------------

The table gives the last run of each top-level test of this document, with
its seed, on the design as it stands. A failing test stays in the suite and
is listed here with its first cause.

================== ==== ====== ==================================================
Test               Seed Result First cause
================== ==== ====== ==================================================
passthrough        1    pass   Passes in the CI run of commit 34e9b0b, 7 s of CPU
pdelay             2    pass   ``NRR`` equal to the model and
                               ``MEAN_LINK_DELAY`` within one LSB on both ports,
                               at both reads
relay              3    pass   34 of 34 relayed Follow_Ups within one LSB
servo_acquire      4    pass   Locked after 18 Syncs, max\|TE\| 0.49 ns over 50
                               Syncs, 79 relayed Follow_Ups within one LSB
chain (2 hops)     3    pass   max\|TE\| 0.23 ns at hop 1 and 1.00 ns at hop 2
                               over 50 Syncs, 80 relayed Follow_Ups per hop
                               within one LSB
chain_h4           3    pass   max\|TE\| 0.24, 0.96, 1.29 and 1.59 ns at hops 1
                               to 4 over 50 Syncs, 80 relayed Follow_Ups per hop
                               within one LSB
resets             5    pass   Passes in the CI run of commit 34e9b0b, 43 s of
                               CPU
speed_change       6    pass   62 of 62 relayed Follow_Ups within one LSB, 7
                               responder exchanges checked by the link partner
pdelay_select      61   pass   Each 1 us response counted once in OUTLIER and
                               hidden by the median; with the minimum,
                               meanLinkDelay within 0.6 ns of the link
trace_large        71   pass   58 Announces on each of ports 1 to 7, every
                               pathTrace equal to the model, 7 of 7 ports with
                               the trace of each of 6 rounds, TRACE_UNDERRUN 0,
                               168 relayed Follow_Ups within one LSB
fifo_brim          72   pass   At 2 ports (``fifo_brim_small``) the floods
                               brought 106 pdelay, 245 sync and 115 announce
                               frames. Every counter balanced with no drop,
                               where the model allows 0 pdelay and up to 110
                               sync drops on a port. 63 relayed Follow_Ups
                               within one LSB, recovery checks pass
fifo_brim          72   pass   At 8 ports (``fifo_brim_large``) every counter
                               balanced from the settled snapshot on. The pdelay
                               flood dropped 9 or 10 requests per port (model
                               at most 33), the sync floods 307 of 851 sync
                               frames, the announce floods none of 517. 292
                               relayed Follow_Ups within one LSB, recovery
                               checks pass. With ``ENABLE`` clear,
                               RX_DROP_PDELAY rose by 5 or 6 on every port
                               within the 32 the service bound allows, with
                               nothing taken
fifo_full          81   pass   At 2 ports (``fifo_full_small``) SW_DROP 3 and
                               EVENT_DROPS 5 after 11 and 13 entries into the
                               8-deep FIFOs, 9 software timestamps and 9 events
                               exact in order, VALID clear after each drain
fifo_full          82   pass   At 8 ports (``fifo_full_large``) SW_DROP 5 and
                               EVENT_DROPS 4 after 69 and 68 entries into the
                               64-deep FIFOs, 65 software timestamps and 65
                               events exact in order, VALID clear after each
                               drain
desc_fill          211  pass   At 4 ports: 84 events balanced, 7 reads cut by
                               a port reset counted in RX_DROP_EPOCH, 5 local
                               frames cut too short to parse, each ended at
                               once with ``err``
desc_fill          212  pass   At 8 ports (``desc_fill_large``): 84 events
                               balanced, 8 reads cut by a port reset counted
                               in RX_DROP_EPOCH, 4 local frames cut too short
                               to parse, at least 164 checked answers per port
                               and 2,114 relayed Follow_Ups equal to the relay
                               model (467 s of CPU)
tx_body_hold       213  pass   Each of the 8 placements reached (2 to 5 times),
                               three bursts of 19 upstream Announces that four
                               waiting Announces sat through (3 on port 1, 1 on
                               port 2), 33 posts answered on every master port,
                               99 Announces equal the model, RX_ANNOUNCE 254 of
                               254 sent, 86 s of CPU
records_reset      241  pass   16 rounds, 36 published exchanges equal to
                               the model right after a reset (both core
                               resets give 400.204 and 400.371 ns, then 40.048
                               and 40.606 ns, the ratio invalid after the
                               first exchange), 16 first relayed Follow_Ups
                               checked, 76 frames in the first cycle after a
                               reset, 20 s of CPU. The earlier failure after a
                               core reset (HI, ``NRR`` and ``STATUS`` reading
                               0x071b35ce) was in the APB master, which let a
                               read return with the end of another process's
                               access
counter_flush      242  pass   Passes in the CI run of commit 34e9b0b, 45 s of
                               CPU
receipt_deadline   243  pass   21 trials before the deadline with no timeout
                               and 4 after it with one. One-step: B ending 8
                               cycles after A's end plus the timeout counted
                               none, 16 counted one. 9 s of CPU
same_cycle_sof     244  pass   At 4 ports, 120 one-step Syncs and 347 one-step
                               Pdelay_Resps equal to the models, 30 Syncs per
                               master port and 55 Pdelay_Resps on port 0 in
                               the cycle of a PHY RX ``sof``. 9 s of CPU
same_cycle_sof     244  pass   At 2 ports (``same_cycle_sof_small``), 40
                               one-step Syncs and 199 one-step Pdelay_Resps
                               equal to the models, 30 Syncs and 39
                               Pdelay_Resps on port 1 and 68 Pdelay_Resps on
                               port 0 in the cycle of a PHY RX ``sof``. 14 s
                               of CPU
same_cycle_sof     244  pass   At 8 ports (``same_cycle_sof_large``), 280
                               one-step Syncs and 726 one-step Pdelay_Resps
                               equal to the models, 30 Syncs and 38 to 65
                               Pdelay_Resps per master port and 64
                               Pdelay_Resps on port 0 in the cycle of a PHY RX
                               ``sof``. 40 s of CPU
egress_commit      245  pass   Passes in the CI run of commit 34e9b0b, 91 s of
                               CPU
reset_sweep        251  pass   Line ``reset_sweep_pdelay`` passes in the CI run
                               of commit 34e9b0b, 81 s of CPU
reset_sweep        252  pass   Line ``reset_sweep_sync`` passes in the CI run of
                               commit 34e9b0b, 89 s of CPU
reset_sweep        253  pass   Line ``reset_sweep_io``: 12 core resets land in
                               all 11 states of the timing I/O engine and the
                               4 of the divide, 234 output starts equal to the
                               model. 7 s of CPU with coverage
reset_sweep        254  pass   Line ``reset_sweep_domain``: the port 1 builder
                               prepares 20 cycles after the Sync's ``eof``, 7
                               port resets until one lands there, domain
                               resets in locked, acquire and holdover, every
                               relock within 34 intervals, counters balanced.
                               28 s of CPU with coverage
tx_gap             261  pass   Passes in the CI run of commit 34e9b0b: at 4 ports
                               105 frame pairs per port in 7 random rounds with
                               transit and local frames, each separated by an
                               idle cycle, 2 s of CPU
tx_gap             261  pass   At 2 ports (``tx_gap_small``) passes in the CI run
                               of commit 34e9b0b
port_reset_sof     262  pass   Passes in the CI run of commit 34e9b0b: every
                               stalled sof stays until taken and its frame ends
                               with eof and err, 14 frames cut, 4 MAC frames
                               intact after the sweep
core_reset_streams 263  pass   Passes in the CI run of commit 34e9b0b: on every
                               port 48 PHY TX frames (16 closed with err by a
                               reset) and 32 MAC RX frames checked, 16 closed
                               with err. 4 s of CPU
apb_reset          261  pass   Passes in the CI run of commit 34e9b0b: 36
                               accesses met by a core reset answered with PSLVERR
                               and read data 0 six cycles after their first
                               access cycle, the next accesses normal
latch_reset        262  pass   Passes in the CI run of commit 34e9b0b: the
                               latched words and every register read their reset
                               values after a core reset, 6 s of CPU
step_wrap          263  pass   Passes in the CI run of commit 4af9b7d: no sample
                               across 1, 15, 16, 17 and 32 steps, 6 normal pairs
                               equal to the model
step_wrap_desc     271  pass   Passes in the CI run of commit 4af9b7d: no
                               sample across 1, 16 and 17 APB steps or domain
                               resets during a 100 Mb/s Sync, 7 normal pairs
                               equal to the model, the monitor cases pass. No
                               Announce taken across 15 or 16 domain resets,
                               the controls taken, 17 s of CPU
pdelay_negative    261  pass   Passes in the CI run of commit 4af9b7d, every
                               check equal to the model: -47.52 ns kept
                               asCapable under thresholds of 0 and 30 ns and
                               +40.25 ns cleared it under 30 ns. ``OUTLIER``
                               moved by 1, 12, 1 and 13 in the four rounds. 48 s
                               of CPU
trace_port_reset   262  pass   Passes in the CI run of commit 34e9b0b: six port
                               resets inside a 12-entry pathTrace Announce, no
                               cut trace relayed, the next Announce relayed with
                               13 entries
tsu_core_reset     263  pass   Passes in the CI run of commit 4af9b7d: no
                               Pdelay_Req left either port while ``PD_CFG`` was
                               off, after power-up and after each of the 24 core
                               resets. The peer delay registers and all 381
                               relayed Follow_Ups match the models, 324 s of CPU
pdelay_enable      281  pass   Passes in the CI run of commit 4af9b7d. In all
                               five cases no Pdelay_Req left or was taken
                               while ``ENABLE`` was clear, and ``LOST`` stayed
                               0. The first request after the set started 28
                               (port 0) and 30 (port 1) cycles after the write.
                               On port 0 it carried sequenceId 1, 7, 13, 16, 18
                               and 1 in the six clears, 13 following the 12
                               sent before the withdrawn request. The peer
                               delay registers matched the model after each
                               case, 55 s of CPU
pdelay_enable      281  pass   Passes in the CI run of commit 4af9b7d at 2
                               ports (``pdelay_enable_small``) with the same
                               sequenceIds and start times, the peer delay
                               registers equal to the model after each case,
                               81 s of CPU
powerup_streams    291  pass   Passes in the CI run of commit 5c4e93a. At 16
                               ports (4 instances), no beat of the 10 to
                               59 beat PHY RX tails on MAC RX, the Pdelay_Req
                               passed and answered on every port, every MAC
                               TX tail beat taken after the reset counted in
                               ``HEADLESS_DROP``, 2 s of CPU
powerup_streams    291  pass   At 2 ports (``powerup_streams_small``) and 8
                               ports (``powerup_streams_large``), the same
                               checks met, under 2 s of CPU each
rx_sof_cut         291  pass   Passes in the CI run of commit 5c4e93a: in all
                               41 trials on 4 ports every beat repeated, one
                               cutting ``sof`` per trial and port, both
                               frames' MAC RX timestamps and every Pdelay_Resp
                               t2 equal to the model, the RX counters, RX_REQ,
                               TX_RESP and RX_SYNC equal to the totals, 6 s of
                               CPU
================== ==== ====== ==================================================

``pdelay_one_step`` (seed 62) passes: the link partner checked 8 one-step
exchanges, port 1 built no Pdelay_Resp_Follow_Up, and one repeated request was
ignored.

The captures of the relay run pass dv/scripts/pcap_check.sh (107 frames, no
fault).

The table gives the last run of each test, from ``make test`` on the default
build unless it says otherwise. ``storm``, ``chain_4d`` and ``liar`` are in
dv/tests_long.list (``make test-long``) and take one to several hours: each
needs hundreds to thousands of Sync intervals of a line of instances, and the
testbench simulates about 40 us per second for a line of two.

The long tests print their figures so far as they run, so a run that you stop
early still gives a partial figure:

============== ================================================================
Test           Progress line
============== ================================================================
storm          max\|TE\| per hop every 50 clean intervals, then after every
               window of 50 storm intervals with the limit of twice the clean
               figure. Each new storm maximum above the clean figure is
               followed by ``storm trace`` lines, at most 20 per hop and one
               per interval
chain_4d       max\|TE\| per hop and domain, Follow_Ups relayed and servo state
               every 100 intervals. ``+CHAIN_4D_SYNCS=n`` shortens the
               measurement to *n* intervals for a quick run
chain_h8       max\|TE\| of domain 0 per hop every 100 intervals
onestep_chain  max\|TE\| of domain 0 per hop every 10 intervals
mixed_chain    As onestep_chain
liar           Comparisons and false alarms (``MON_FAULTS``) every 100 clean
               intervals
============== ================================================================

================ ==== ========== ==============================================
Test             Seed Result     Figures
================ ==== ========== ==============================================
pdelay_repeat    36   pass       ``REQ_REPEAT`` +3 for 3 repeated requests, none
                                 answered twice, the other port's request
                                 answered every time, 19 of 19 Pdelay_Resp and
                                 19 of 19 Pdelay_Resp_Follow_Up times exact,
                                 with the grandmaster model's requests on
                                 port 0 and every copy of a repeated request
                                 kept (825 s of CPU on a tb_top build with
                                 only the test files it uses, at -O0)
holdover         32   pass       Holdover with PTSF-lossSync in STATUS and
                                 SLAVE_PORT, IRQ bit 1 and ``irq`` set,
                                 ``FREQ_ADJ`` kept for 25 intervals, locked
                                 again with no servo step (844 s)
restart_mid_pair 35   pass       ``DISCARD_STALE``, ``FU_TIMEOUT`` and
                                 ``FU_NO_MATCH`` each +3 for 3 restarts, no
                                 sample or relay from a mixed pair
freq_step        33   pass       +90 ppm grandmaster step while locked,
                                 ``FREQ_ADJ`` moved by 4,931,397 (expected
                                 4,831,838), max\|TE\| 0.67 ns over 50
                                 intervals (219 s of CPU)
fu_late          34   pass       Follow_Up after the next Sync (550 s)
storm            9    fail       ``HOPS=4``, 300 and 300 intervals: max\|TE\|
                                 clean 0.89, 1.39, 1.80 and 1.99 ns, storm 1.47,
                                 3.28, 3.68 and 4.68 ns at hops 1 to 4 (hops 2
                                 to 4 above twice the clean figure). Every
                                 counter exact, no mis-paired time, good
                                 samples within 13.6 ns of the time error. Each
                                 traced excess follows two or three lost Sync
                                 samples in a row, after which the servo kept
                                 its last adjust. Run before ``P_HOLD``; with it
                                 the 50-interval form passed at every hop
chain_4d         31   pass       ``HOPS=4``, 1,000 intervals, max\|TE\| of
                                 domains 0, 1, 20 and 21: hop 1 9.90, 10.73,
                                 9.64 and 9.27 ns, hop 2 20.61, 16.05, 15.38
                                 and 14.54 ns, hop 3 23.54, 21.61, 22.96 and
                                 21.36 ns, hop 4 30.28, 22.63, 22.18 and 22.18
                                 ns. 1,000 Follow_Ups relayed and checked per
                                 domain and hop, none failed (5,217 s)
chain_h8         3    pass       ``HOPS=8``, 10 ns link-delay noise and MAC
                                 traffic on every hop, 200 intervals after
                                 lock: max\|TE\| 8.39, 11.02, 13.22, 14.53,
                                 15.94, 17.07, 21.85 and 21.77 ns at hops 1 to
                                 8 (limits 15 to 120 ns). 230 relayed
                                 Follow_Ups per hop within one LSB, 960 to
                                 1,004 MAC frames per port (2,601 s)
liar             21   pass       Flagged 9.93 intervals after the first changed
                                 Follow_Up, 0 false alarms in 2,000 clean
                                 intervals (2,644 s, on a build before the last
                                 changes to the BMCA, peer delay and editor)
mon              22   pass       Thresholds, persistence, skips and the domain
                                 reset rule agree with the model (385 s)
io_out           23   pass       345 start edges on four outputs, 0 errors
io_event         24   pass       53 events exact, 21 glitches rejected, lag
                                 13.3 ns to 18.2 ns behind the pin
gate             25   pass       138 starts on the grid of base 0 at 1.7e9 s
                                 (114, 6, 15 and 3 on ports 0 to 3) across two
                                 steps, ``GATE_STARTS`` equal on every port
gate_large       25   pass       At 8 ports: 276 starts (114, 6, 15 and 3 on
                                 ports 0 to 3 and again on ports 4 to 7),
                                 ``GATE_STARTS`` equal on every port, 0 errors
                                 (116 s of CPU)
service_flood    91   pass       32,622 flood frames in 74 intervals, 55
                                 upstream pairs relayed on all three master
                                 ports with the Sync at most 36 cycles and the
                                 Follow_Up at most 83 cycles after the upstream
                                 push, grandmaster Sync intervals 9,656 to
                                 9,876 cycles, Announce intervals at most
                                 78,128 cycles, every counter equal to the
                                 frames sent with no drop, Sync receipt timeout
                                 at +29,304 and Announce receipt timeout at
                                 +234,392 cycles (91 s of CPU, with the older limits).
                                 With the limits of the specification (seed 91,
                                 tb_top build with only the test files it
                                 uses, at -O0, 1,226 s of CPU): pass, 32,623
                                 flood frames, 55 of 55 pairs relayed on every
                                 master port, Sync at most 36 and Follow_Up
                                 at most 83 cycles (bounds 4,624 and 5,107),
                                 grandmaster Syncs at most 110 cycles apart
                                 from their grid (band 4,603), Announces at
                                 most 78,128 cycles apart, Announce receipt
                                 timeout at +234,393 cycles (window +234,375
                                 to +234,420), with the grandmaster model
                                 initiating peer delay on port 0
================ ==== ========== ==============================================

Not covered yet
---------------

- Simulation results of the one-step and transparent-clock tests above. The
  ``edit`` unit test (``make test TEST=edit``) covers the
  editor with the TSU, the builder and the arithmetic engine: every frame is
  compared byte for byte with a frame built by ``atw_ref_pkg``.
- The PTSF demotion and the uncertain flag of the BMCA, and pathTrace
  relaying between instances. The storm
  spoils frames only on the links of the grandmaster and the partner, not
  between two instances.
- The monitor and timing I/O at another domain count.
- The servo is not compared with the double-precision loop model
  (``atw_servo_model``) at the top level. The sample monitor places each
  sample within 50 us of the time error, which is enough to tell a spoiled
  or mis-paired sample but does not check the offset arithmetic.
- In ``corpus`` the port has no peer delay partner, so it is not asCapable and
  the servo takes no sample. The sample check there can only fail if that
  changes.
- Port count other than 4 and domain count other than 4 at the top level. The
  ``_small`` and ``_large`` lines of dv/tests.list exist, but those sizes do
  not compile while a test file gives a fixed number of elements to an array
  sized by ``NP`` or ``ND``.
