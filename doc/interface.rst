Atwater-PTP interface specification
===================================

Atwater-PTP (top module ``atw_ptp``) sits between the MACs and the PHY adapters
of a bridge. Every frame of every port passes through it. It timestamps event
messages at the PHY reference plane, runs the IEEE Std 802.1AS-2020 protocol in
hardware, edits transit frames on egress, and keeps one free-running LocalClock
and up to four domain clocks. You configure it over APB4 and afterwards only read
status. This document gives everything that is seen at the ports and registers.

Parameters
----------

============== ======= ==================================================
Parameter      Default Range
============== ======= ==================================================
``NUM_PORTS``  4       2 to 8
``NUM_DOMAINS`` 4      1 to 4
``FIFO_DEPTH`` 16      8 to 64, power of two (two-step, software timestamp
                       and event FIFOs)
============== ======= ==================================================

The stored pathTrace is at most 64 entries (``PATH_TRACE_MAX``).

Clock and reset
---------------

Everything runs on ``clk`` at 80 MHz (12.5 ns). Every input is sampled on the
rising edge of ``clk`` and every output is driven from a register, except where a
port table says otherwise. ``pps_in`` and ``event_in`` are asynchronous and pass
through a two-stage synchronizer.

There are three resets.

============ ================================ =====================================
Reset        Asserted by                      Effect
============ ================================ =====================================
core         ``rst_n`` low (synchronous)      Every control register of the block,
                                              every register field to its reset
                                              value, every counter to zero. Clocks
                                              restart at zero.
port *p*     ``PORT_RESET[p]`` set, or        The port's parser, TSU, builder,
             ``port_link_up[p]`` low          editor and FIFOs, the port's state in
                                              every engine (pdelay exchange,
                                              asCapable, sync receipt, announce
                                              information), its pathTrace slots.
                                              Registers and counters are kept.
domain *d*   ``DOM_RESET[d]`` set, or         The domain's state in the sync
             ``DOM_CFG(d).ENABLE`` clear      engine, servo (window, integrator,
                                              state to free-run), BMCA and monitor,
                                              and its queued samples. The domain
                                              clock keeps running. Registers and
                                              counters are kept.
============ ================================ =====================================

While a port is in reset its ``s_mac_tx_ready`` is low, and frames arriving on
its PHY RX stream are still passed to the MAC RX stream but produce no
descriptor. A port reset that begins inside a PHY TX frame ends that frame at
once with an ``eof`` beat carrying ``err``. After a port reset, MAC TX beats that
arrive without a preceding ``sof`` (the tail of a frame cut by the reset) are
accepted and dropped.

Each port and each domain has a 4-bit reset epoch that advances when its reset
is asserted. Every item that waits in a shared unit on behalf of a port or
domain (arithmetic request, descriptor, servo sample, two-step record, TX
request) carries the epoch it was created in, and a consumer drops an item
whose epoch is stale. The first frame, APB access or timer event in the first
cycle after a reset ends is handled normally.

Number formats
--------------

=================== ========================================================
Quantity            Format
=================== ========================================================
clock value         seconds[47:0], nanoseconds[29:0] (wraps at 10^9),
                    fraction[31:0] of a nanosecond; 110 bits
clock increment     nanoseconds[4:0] and fraction[31:0]; nominal 12.5 ns
timestamp           seconds[47:0], nanoseconds[29:0], fraction[15:0]; 94 bits
time interval       signed, units of 2^-16 ns (the correctionField scale),
                    64 bits; 48 bits when it is a multiplier operand
offset sample       clock-value format with signed seconds: the value is
                    seconds + (nanoseconds + fraction / 2^32) / 10^9 with the
                    nanoseconds always in [0, 10^9)
rate offset         signed 32-bit epsilon, ratio = 1 + epsilon x 2^-41
frequency adjust    signed 32-bit, units of 2^-32 ns per cycle (about
                    0.019 ppb)
=================== ========================================================

Timestamps have a resolution of 12.5 ns / 16 = 0.78125 ns.

Timestamps
----------

Let *T* be the value of a clock in the cycle in which a start-of-frame beat is
transferred on a PHY stream, as the time-of-day outputs show it in that cycle.

================= ==========================================================
Direction         Timestamp
================= ==========================================================
ingress           *T* - ``RX_LAT`` - phase x 0.78125 ns, where phase is
                  ``s_phy_rx_phase`` with the ``sof`` beat and ``RX_LAT`` is
                  the port's latency register for the speed sampled with the
                  ``sof`` beat
ingress, Sync     as above, minus the port's ``ASYMMETRY`` register, in both
                  LocalClock and domain time; no other message and no other
                  unit applies the asymmetry
egress            *T* + ``TX_LAT`` + phase x 0.78125 ns, where phase is
                  ``m_phy_tx_phase`` returned with ``m_phy_tx_phase_valid``
================= ==========================================================

The same rule gives the LocalClock timestamp and the timestamp in the
message's domain. A domain timestamp carries the domain's step epoch at the
capture cycle.

Ports
-----

Signals of the per-port streams are vectors with one bit (or one field) per
port, port 0 in the low bits.

Global signals
~~~~~~~~~~~~~~

=================== ====== ============ ===================================
Port                Dir    Width        Description
=================== ====== ============ ===================================
``clk``             in     1            Core clock, 80 MHz
``rst_n``           in     1            Core reset, active low, synchronous
``s_apb_psel``      in     1            APB4 select
``s_apb_penable``   in     1            APB4 enable
``s_apb_pwrite``    in     1            APB4 write
``s_apb_paddr``     in     16           APB4 byte address
``s_apb_pwdata``    in     32           APB4 write data
``s_apb_pstrb``     in     4            APB4 write strobes
``s_apb_pprot``     in     3            APB4 protection, ignored
``s_apb_prdata``    out    32           APB4 read data
``s_apb_pready``    out    1            APB4 ready
``s_apb_pslverr``   out    1            APB4 error
``irq``             out    1            Interrupt, level, active high
``port_link_up``    in     NUM_PORTS    Link up per port
``port_speed``      in     NUM_PORTS    1 for 1 Gb/s, 0 for 100 Mb/s
``pps_in``          in     1            1PPS input, asynchronous
``event_in``        in     4            Event inputs, asynchronous
``periodic_out``    out    4            Periodic or 1PPS outputs
``gate_start``      out    NUM_PORTS    Gate-cycle start strobe, one cycle
``gate_phase``      out    4 x NUM_PORTS Sub-cycle phase of the start
``tod_sec``         out    48 x ND      Time of day, seconds, per domain
``tod_ns``          out    30 x ND      Time of day, nanoseconds
``tod_frac``        out    16 x ND      Time of day, top 16 fraction bits
``tod_epoch``       out    4 x ND       Step epoch of the domain clock
=================== ====== ============ ===================================

Frame streams
~~~~~~~~~~~~~

Each port has four 16-bit frame streams. A beat is transferred in a cycle in
which ``valid`` is high (and ``ready`` is high, where the stream has one). A
frame runs from the destination address to the FCS inclusive, first byte in
bits 15:8.

=========== ==== ================================================================
Field       Bits Meaning
=========== ==== ================================================================
``valid``   1    A beat is present
``data``    16   Two bytes, first byte in bits 15:8
``sof``     1    First beat of a frame
``eof``     1    Last beat of a frame
``odd``     1    With ``eof``: the last beat holds one byte, in bits 15:8
``err``     1    With ``eof``: the frame was received or sent in error
=========== ==== ================================================================

================ ========= ======= ==========================================
Stream           Prefix    Ready   Sideband
================ ========= ======= ==========================================
PHY RX (in)      s_phy_rx  none    ``s_phy_rx_phase[3:0]`` with ``sof``
MAC RX (out)     m_mac_rx  none    ``m_mac_rx_ts[93:0]`` with ``sof``
MAC TX (in)      s_mac_tx  yes     with ``sof``: ``s_mac_tx_transit``,
                                   ``s_mac_tx_ts[93:0]``,
                                   ``s_mac_tx_in_port[2:0]``,
                                   ``s_mac_tx_sw_req``, ``s_mac_tx_sw_tag[15:0]``
PHY TX (out)     m_phy_tx  yes     returns ``m_phy_tx_phase_valid`` and
                                   ``m_phy_tx_phase[3:0]``
================ ========= ======= ==========================================

PHY RX carries one beat per cycle at 1 Gb/s or one beat in about every
thirteen cycles at 100 Mb/s, with idle cycles between beats. The adapter gives
the sub-cycle phase with every ``sof`` beat.

MAC RX repeats the PHY RX stream, beat for beat and with the same idle cycles,
a fixed 6 cycles later, unchanged whether or not the frame is a good PTP
message. ``m_mac_rx_ts`` is the LocalClock ingress timestamp of the frame
(without asymmetry) and is valid with ``sof``.

MAC TX must present a beat in every cycle from ``sof`` to ``eof``. Within a
frame, ``s_mac_tx_valid`` stays high and only ``s_mac_tx_ready`` paces the
transfer, because the egress path is a short delay line and not a frame store.
The sideband is sampled with the ``sof`` beat. ``s_mac_tx_transit`` marks a frame
forwarded from another port, with its LocalClock ingress timestamp in
``s_mac_tx_ts`` and the ingress port in ``s_mac_tx_in_port`` (used for
transparent-clock correction). ``s_mac_tx_sw_req`` asks for the egress timestamp
of the frame to be pushed with ``s_mac_tx_sw_tag`` into the port's software
timestamp FIFO.

PHY TX never has an idle cycle inside a frame: once ``sof`` is offered,
``m_phy_tx_valid`` stays high until ``eof``. The adapter may drop
``m_phy_tx_ready`` at any beat. It returns the departure phase with a one-cycle
``m_phy_tx_phase_valid`` strobe at most 3 cycles after the cycle in which the
``sof`` beat was accepted. A returned phase that arrives later is ignored and
the frame's egress timestamp is dropped and counted.

Locally generated frames (from the protocol engines) and MAC TX frames share
PHY TX. They are switched only at frame boundaries and a frame is never
preempted. Local frames win, except that after ``MAC_FAIR`` local frames in a
row a waiting MAC frame is sent next.

Message formats
---------------

Generated messages use the IEEE Std 802.1AS-2020 layer-2 format: destination
01-80-C2-00-00-0E, the port's source MAC address from ``TX_SRC_MAC``, EtherType
0x88F7, versionPTP 2, minorVersionPTP 1, and sourcePortIdentity made of
``CLOCK_ID`` and port number *p* + 1. Frames below 64 bytes are padded.

================== ============ ========= ====================================
Message            majorSdoId   Length    Notes
================== ============ ========= ====================================
Sync (two-step)    domain's     44        twoStepFlag set
Follow_Up          domain's     76        Follow_Up information TLV
Pdelay_Req         2 (CMLDS)    54        domainNumber 0, minorSdoId 0
Pdelay_Resp        2 (CMLDS)    54        requestReceiptTimestamp is t2
Pdelay_Resp_FU     2 (CMLDS)    54        responseOriginTimestamp is t3
Announce           domain's     64 + 8N   pathTrace TLV of N entries
Signaling          domain's     60        one organization extension TLV
================== ============ ========= ====================================

The parser accepts the same messages untagged, with one or two VLAN tags
(0x8100 or 0x88A8), and over UDP ports 319 and 320 in IPv4 and IPv6. Only
layer-2 messages produce descriptors for the protocol engines. UDP messages are
checked and counted and are edited on egress by the transparent-clock
function.

Protocol behaviour
------------------

This section fixes the arithmetic that the reference model follows.

Peer delay (CMLDS, once per port for every domain). With t1 the Pdelay_Req
egress time, t2 and t3 the responder's receipt and response times, and t4 the
Pdelay_Resp ingress time, all exchanges *n* in the window of ``PD_NRR_WINDOW``
exchanges give neighborRateRatio = (t3[n] - t3[0]) / (t4[n] - t4[0]), and
meanLinkDelay = ((t4 - t1) x neighborRateRatio - (t3 - t2)) / 2. An exchange that
receives more than one Pdelay_Resp is abandoned. Pdelay_Resp_Follow_Up is
matched on sourcePortIdentity as well as sequenceId.

Sync on a slave port. The engine pairs Sync and Follow_Up by sequenceId and
sourcePortIdentity. With *t* the LocalClock ingress time of the Sync (already
corrected for asymmetry by the TSU):

- upstreamTxTime = *t* - meanLinkDelay / neighborRateRatio
- rateRatio = (1 + cumulativeScaledRateOffset x 2^-41) x neighborRateRatio
- offset sample = domain ingress time - (preciseOriginTimestamp +
  correctionField of Sync and Follow_Up + meanLinkDelay x rateRatio /
  neighborRateRatio)

Relay on a master port (two-step). The relayed Follow_Up carries the received
preciseOriginTimestamp and correctionField = received correctionField +
rateRatio x (egress time - upstreamTxTime), and cumulativeScaledRateOffset of the
new rateRatio. The relay uses LocalClock times only and never the
servo-steered domain clock.

Sequence rules. A Sync whose sequenceId is not newer than the last accepted
one (in 16-bit sequence order) from the same sourcePortIdentity is discarded and
counted. The stored sequenceId is cleared on a sync receipt timeout and when the
accepted sourcePortIdentity changes, so a restarted neighbour is accepted again
within one interval. Discarded Syncs do not restart the receipt timeout. A new
Sync replaces a pending one whose Follow_Up has not come. A Follow_Up that
matches no pending Sync is discarded and counted.

Where requests meet
-------------------

=============================== =============================================
Resources                       Outcome
=============================== =============================================
Servo and APB step a domain     The APB step is applied; the servo step of
clock in the same cycle         the same cycle is dropped and counted in
                                ``STEP_DROPPED``. Both advance the step epoch.
Step and slew together          A step cancels a slew in progress.
Servo frequency adjust and APB  Independent: the domain increment is
increment write                 ``INC`` + servo adjust + slew.
Two engines on one port's       Fixed priority per line: Pdelay_Resp, Sync,
egress                          Follow_Up and Pdelay_Resp_Follow_Up (round
                                robin between the two), Pdelay_Req,
                                Announce, Signaling.
Clients of the multiplier       Round robin, one issue per cycle; a client
                                waits at most NUM_MUL - 1 cycles.
Clients of the divider          Round robin, one divide at a time; a client
                                waits at most 2 x 52 cycles.
Parser and builder on one       Parser writes first through a two-entry
pathTrace store                 buffer; a builder read waits.
APB access and a counter        The counter value read is the one before the
increment in the same cycle     increment; no increment is lost.
=============================== =============================================

Register access
---------------

Registers are 32 bits wide at word-aligned addresses. An access takes the APB
setup cycle and three access cycles (``s_apb_pready`` is low in the first two).
A read or write of an address that no register decodes, and a write with
``s_apb_pstrb`` other than 4'hF, completes with ``s_apb_pslverr`` high and has
no effect. Counters are 32 bits, saturate at all ones and are cleared by a
write of any value.

A value wider than 32 bits occupies consecutive words with the least
significant word at the lowest address. Reading that word latches the other
words, so a later read of them returns the value of the same instant.

Register map
------------

============== ================ ==================================
Base           Size             Block
============== ================ ==================================
0x0000         0x400            Global
0x0400         0x400            Clocks
0x0800         0x400            Servo
0x0C00         0x400            Sync
0x1000         0x400            BMCA
0x1400         0x400            Peer delay
0x1800         0x400            Monitor
0x1C00         0x400            Timing I/O
0x2000 + 0x400 x *p* 0x400      Port *p*: RX at +0x000, TSU at +0x100,
                                TX at +0x200, editor at +0x300
============== ================ ==================================

Global registers
~~~~~~~~~~~~~~~~

=========== ============== ===== ========== =====================================
Offset      Name           Access Reset     Fields
=========== ============== ===== ========== =====================================
0x000       ID             RO    0x41545750 ASCII "ATWP"
0x004       PARAMS         RO    -          [3:0] NUM_PORTS, [7:4] NUM_DOMAINS,
                                            [15:8] FIFO_DEPTH
0x008       SCRATCH        RW    0
0x010       IRQ_STATUS     W1C   0          One bit per source (table below)
0x014       IRQ_ENABLE     RW    0          ``irq`` = OR of status AND enable
0x020       CLOCK_ID_LO    RW    0          clockIdentity [31:0]
0x024       CLOCK_ID_HI    RW    0          clockIdentity [63:32]
0x030       PORT_RESET     RW    0          Bit *p* holds port *p* in reset
0x034       DOM_RESET      RW    0          Bit *d* holds domain *d* in reset
0x040 + 4d  DOM_CFG(d)     RW    see text   [0] ENABLE, [15:8] domainNumber,
                                            [19:16] majorSdoId,
                                            [27:20] minorSdoId
0x050       EPOCHS         RO    0          [4p+3:4p] port epochs (ports 0-3)
0x054       DOM_EPOCHS     RO    0          [4d+3:4d] domain epochs
=========== ============== ===== ========== =====================================

``DOM_CFG(d)`` resets to domainNumber *d*, majorSdoId 1, minorSdoId 0 and
ENABLE clear.

============ ===============================================================
IRQ bit      Source
============ ===============================================================
0            Servo state change in any domain
1            PTSF-lossSync raised in any domain
2            asCapable change on any port
3            Port role change
4            Monitor fault flag raised
5            Software timestamp available
6            Event input captured
7            Multiple Pdelay responders detected
8            Timestamp record dropped (FIFO full or late phase)
9            Descriptor dropped (class FIFO full)
10           Announce receipt timeout
11           Domain clock stepped
============ ===============================================================

Clock registers
~~~~~~~~~~~~~~~

Domain *d* registers are at 0x100 + 0x40 x *d* inside the block.

=========== ============== ====== ======== ====================================
Offset      Name           Access Reset    Fields
=========== ============== ====== ======== ====================================
0x000       SNAPSHOT       WO     -        Write 1: capture LocalClock and every
                                           domain clock in one cycle
0x010       LOCAL_FRAC     RO     0        Snapshot of LocalClock, fraction
0x014       LOCAL_NS       RO     0        nanoseconds
0x018       LOCAL_SEC_LO   RO     0        seconds [31:0]
0x01C       LOCAL_SEC_HI   RO     0        seconds [47:32]
0x020       LOCAL_INC_NS   RW     12       LocalClock increment, [4:0] ns
0x024       LOCAL_INC_FRAC RW     2^31     LocalClock increment, fraction
+0x00       TIME_FRAC      RO     0        Snapshot of domain clock, fraction
+0x04       TIME_NS        RO     0        nanoseconds
+0x08       TIME_SEC_LO    RO     0        seconds [31:0]
+0x0C       TIME_SEC_HI    RO     0        seconds [47:32]
+0x10       INC_NS         RW     12       Base increment, [4:0] ns
+0x14       INC_FRAC       RW     2^31     Base increment, fraction
+0x18       ADJ            RO     0        Servo frequency adjust in force
+0x20       SET_FRAC       RW     0        Operand of CMD, fraction
+0x24       SET_NS         RW     0        nanoseconds
+0x28       SET_SEC_LO     RW     0        seconds [31:0]
+0x2C       SET_SEC_HI     RW     0        seconds [47:32]
+0x30       CMD            WO     -        1: load SET as the time, 2: step by
                                           SET as a signed offset, 3: slew by
                                           SLEW_AMOUNT
+0x34       SLEW_RATE      RW     2^26     Largest slew per cycle, 2^-32 ns
+0x38       SLEW_AMOUNT    RW     0        Signed ns to slew; reads remaining
+0x3C       STEP_STATUS    RO     0        [3:0] step epoch, [31:16] steps
=========== ============== ====== ======== ====================================

A step or load takes effect in one cycle and advances the step epoch. A slew
adds at most ``SLEW_RATE`` to the increment of each cycle, and never lets the
effective increment fall below half the base increment, so domain time stays
monotonic. A seconds rollover is exact: nanoseconds wrap from 999 999 999 to 0
and carry into seconds in the same cycle.

Other blocks
~~~~~~~~~~~~

The registers of the servo, sync, BMCA, peer delay, monitor, timing I/O and
port blocks are given in the sections below.

.. Unit register sections follow.

Servo registers
~~~~~~~~~~~~~~~

(servo register table)

Sync registers
~~~~~~~~~~~~~~

(sync register table)

BMCA registers
~~~~~~~~~~~~~~

(bmca register table)

Peer delay registers
~~~~~~~~~~~~~~~~~~~~

(pdelay register table)

Monitor registers
~~~~~~~~~~~~~~~~~

(mon register table)

Timing I/O registers
~~~~~~~~~~~~~~~~~~~~

(io register table)

Port RX registers
~~~~~~~~~~~~~~~~~

(rx register table)

Port TSU registers
~~~~~~~~~~~~~~~~~~

(tsu register table)

Port TX registers
~~~~~~~~~~~~~~~~~

(tx register table)

Port editor registers
~~~~~~~~~~~~~~~~~~~~~

(edit register table)

Test timescale
--------------

(test timescale)
