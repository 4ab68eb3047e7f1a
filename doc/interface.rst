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

=============== ======= ==================================================
Parameter       Default Range
=============== ======= ==================================================
``NUM_PORTS``   4       2 to 8
``NUM_DOMAINS`` 4       1 to 4
``FIFO_DEPTH``  16      8 to 64, power of two (two-step, software timestamp
                        and event FIFOs)
=============== ======= ==================================================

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
                                              restart at zero. Open PHY TX and
                                              MAC RX frames are closed as below.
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
accepted and dropped. ``s_mac_tx_ready`` is driven from a register, so in the
first cycle of a core reset it still shows its value from before the reset. A
beat taken in that cycle is lost with the rest of its frame.

A port reset or a core reset closes the PHY TX stream in the same way. Take the
first cycle in which the reset is in force. If a beat inside a frame is offered
and not taken in that cycle, it becomes the frame's ``eof`` beat with ``err``.
If a ``sof`` beat is offered and not taken, it stays offered unchanged, and in
the cycle after it is taken PHY TX offers an ``eof`` beat with ``err``. If a
``sof`` or a later beat other than the ``eof`` is taken in that cycle, PHY TX
offers an ``eof`` beat with ``err`` in the next cycle. Each of these beats stays
offered until it is taken, whether or not the reset is still in force, and no
new frame starts before it is taken. A ``sof`` beat taken in a reset cycle or
during the close gets no egress timestamp.

A core reset also closes MAC RX. If a MAC RX frame is open after the beat of the
first reset cycle, MAC RX shows one ``eof`` beat with ``err`` (data 0) in the
next cycle. Beats in the 6-cycle delay line and PHY RX beats in reset cycles are
lost. After every core reset, the power-up reset included, PHY RX beats are not
passed to MAC RX up to the next ``sof``, which starts a frame normally, or the
next ``eof``, which is dropped too. The rest of a PHY RX frame that is open
during the reset therefore never reaches MAC RX. The closing beats need the
stream state of the last frame, which has no defined value at power-up. Hold
``rst_n`` low with ``m_phy_tx_ready`` high for at least 4 cycles at power-up,
and drop any beat PHY TX or MAC RX shows during that reset. In its first cycle
``s_mac_tx_ready`` has no defined value either.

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
                    with seconds in bits 93:46, nanoseconds in 45:16,
                    fraction in 15:0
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

=================== ====== ============== ===================================
Port                Dir    Width          Description
=================== ====== ============== ===================================
``clk``             in     1              Core clock, 80 MHz
``rst_n``           in     1              Core reset, active low, synchronous
``s_apb_psel``      in     1              APB4 select
``s_apb_penable``   in     1              APB4 enable
``s_apb_pwrite``    in     1              APB4 write
``s_apb_paddr``     in     16             APB4 byte address
``s_apb_pwdata``    in     32             APB4 write data
``s_apb_pstrb``     in     4              APB4 write strobes
``s_apb_pprot``     in     3              APB4 protection, ignored
``s_apb_prdata``    out    32             APB4 read data
``s_apb_pready``    out    1              APB4 ready
``s_apb_pslverr``   out    1              APB4 error
``irq``             out    1              Interrupt, level, active high
``port_link_up``    in     NUM_PORTS      Link up per port
``port_speed``      in     NUM_PORTS      1 for 1 Gb/s, 0 for 100 Mb/s
``pps_in``          in     1              1PPS input, asynchronous
``event_in``        in     4              Event inputs, asynchronous
``periodic_out``    out    4              Periodic or 1PPS outputs
``gate_start``      out    NUM_PORTS      Gate-cycle start strobe, one cycle
``gate_phase``      out    4 x NUM_PORTS  Sub-cycle phase of the start
``tod_sec``         out    48 x ND        Time of day, seconds, per domain
``tod_ns``          out    30 x ND        Time of day, nanoseconds
``tod_frac``        out    16 x ND        Time of day, top 16 fraction bits
``tod_epoch``       out    4 x ND         Step epoch of the domain clock
=================== ====== ============== ===================================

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

A MAC TX frame is at least 14 bytes (7 beats) long. MAC TX must present a beat
in every cycle from ``sof`` to ``eof``. Within a frame, ``s_mac_tx_valid`` stays
high and only ``s_mac_tx_ready`` paces the transfer, because the egress path is
a short delay line and not a frame store. The sideband is sampled with the
``sof`` beat. ``s_mac_tx_transit`` marks a frame forwarded from another port,
with its LocalClock ingress timestamp in ``s_mac_tx_ts`` and the ingress port in
``s_mac_tx_in_port`` (used for transparent-clock correction).
``s_mac_tx_sw_req`` asks for the egress timestamp of the frame to be pushed with
``s_mac_tx_sw_tag`` into the port's software timestamp FIFO.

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
Announce           domain's     68 + 8N   pathTrace TLV (4-byte header)
                                          of N entries; 64 without the TLV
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
counted. The stored sequenceId is marked invalid on a sync receipt timeout and
when the accepted sourcePortIdentity changes, so a restarted neighbour is
accepted again within one interval. ``LAST_SEQ`` then reads with its valid bit
clear and keeps the old sequenceId in [15:0]. Discarded Syncs do not restart the receipt timeout. A new
Sync replaces a pending one whose Follow_Up has not come. A Follow_Up that
matches no pending Sync is discarded and counted.

Where requests meet
-------------------

=============================== =============================================
Resources                       Outcome
=============================== =============================================
Servo and APB step a domain     The APB step is applied; the servo step of
clock in the same cycle         the same cycle is dropped and counted in
                                ``STEP_DROPPED``. The step epoch advances once.
Step and slew together          A step cancels a slew in progress.
Servo frequency adjust and APB  Independent: the domain increment is
increment write                 ``INC`` + servo adjust + slew.
Two engines on one port's       Fixed priority per line: Pdelay_Resp, Sync,
egress                          Follow_Up and Pdelay_Resp_Follow_Up (round
                                robin between the two), Pdelay_Req,
                                Announce, Signaling.
Two engines write bodies to one The pdelay engine, then the sync engine,
port's TX body memory           then the BMCA, chosen a cycle ahead. The
                                loser keeps its word and offers it again.
Clients of the multiplier       Round robin, one issue per cycle; a client
                                waits at most NUM_MUL - 1 cycles.
Clients of the divider          Round robin, one divide at a time; a client
                                waits at most 2 x 51 cycles.
Parser and builder on one       Parser writes first through a two-entry
pathTrace store                 buffer; a builder read waits.
APB access and a counter        The counter value read is the one before the
increment in the same cycle     increment; no increment is lost (see
                                Counters).
Servo step and samples of the   Every sample of the domain is dropped and
same domain already queued      counted in ``STALE_DROP`` until the step
                                epoch has advanced.
Clear of a servo, monitor or    The counter restarts from the increment.
I/O counter and its increment
in the same cycle
Generators waiting for          One alignment at a time, lowest index
alignment                       first (periodic outputs 0 to 3, then gates).
Events of several inputs in     One push per cycle, lowest input first; each
one cycle                       input holds one event while it waits.
=============================== =============================================

PathTrace store
---------------

Every port has one pathTrace store of *S* slots, each holding up to 64 entries
of 64 bits, in one *S* x 64 x 64 single-port RAM. The RAM wrapper builds a
depth that no single macro fits from a large and a small macro, each aligned
to its own size, where the two together are shorter than the next macro up,
so the 1,216 rows of 4 ports take a 1024 x 64 and a 256 x 64 macro. A received Announce writes its
trace into a slot of its own port's store, and the descriptor carries the slot
index. The BMCA then either makes the slot the committed trace of the
Announce's domain or releases it. Builders of any port read any store to relay
a committed trace.

A slot is free when it is not being written by the parser, not held by a
queued descriptor, not committed by any domain, not named by a posted Announce
TX request and not held by a builder. Only a free slot is allocated. A slot
index is 5 bits wide (``ATW_TRACE_SLOT_W``) in the descriptor, the TX request and
the store ports.

The store has one slot for every holder that can name a slot of one store at
the same time, so a parser always finds a free slot:

=========================================== ==================
Holder of a slot of store *p*               Slots
=========================================== ==================
Parser of port *p*, frame in progress       1
Descriptors in port *p*'s announce class    4
Descriptors in the BMCA (one evaluated and  2
its release or commit in flight, the next
one being read)
Committed traces, one per domain            ``NUM_DOMAINS``
Posted Announce requests, one per port      ``NUM_PORTS``
Builder holds, one per port                 ``NUM_PORTS``
=========================================== ==================

*S* = 7 + ``NUM_DOMAINS`` + 2 x ``NUM_PORTS``, which is 19 slots (1,216 x 64)
at 4 ports and 4 domains, 27 slots (1,728 x 64) at 8 ports and 4 domains and 12
slots (768 x 64) at 2 ports and 1 domain. Every port can name a slot of any
store, its own included in the sweep after a role change, and a posted request
and a build of one port name different slots once the domain has committed a
newer trace between the two posts. With this count a parser is refused a slot
only during a port reset.

============== ================================================================
Event          Effect on the slot
============== ================================================================
alloc_req      The store picks a free slot round robin after the last one
               granted, from the slot states of the request cycle, and in
               the next cycle ``alloc_grant`` is high with that slot in
               ``alloc_slot``. With no free slot ``alloc_grant`` stays low in
               that cycle and you must drop the trace. Each cycle with
               ``alloc_req`` high is one request.
done, keep=1   The slot passes from the parser to the queued descriptor.
done, keep=0   The slot is freed.
bm, commit=1   The slot becomes the committed trace of domain ``bm_dom`` and
               the descriptor hold is released. The domain's previous committed
               slot, on whichever port, is released. A commit of a slot that no
               descriptor holds is ignored.
bm, commit=0   The descriptor hold is released. If the slot is the committed
               trace of ``bm_dom``, the commit is dropped as well, which is how
               the BMCA releases an aged trace.
post           While ``post_valid`` of port *b* is high, the slot
               ``post_slot`` of store ``post_port`` is held. It is driven by
               the BMCA's Announce request register of port *b* (valid, with
               TR_VALID set, TR_OVERFLOW clear and TR_LEN above 0), so the
               hold starts in the cycle after the post and ends when the
               request is taken, dropped as stale or withdrawn by a reset of
               port *b*.
hold, set=1    The builder of the requesting port holds the slot. A builder has
               one hold, and a new one replaces the old. The hold is set in the
               cycle after the take, which is the first cycle without the post
               hold, and also blocks the slot in that cycle.
hold, set=0    The builder's hold is released.
port reset p   Every slot of store *p* that is not held by a builder or named
               by a posted request is freed, including commits on store *p*,
               and the write buffer is emptied. No unit is told, the BMCA ages
               that port's information itself. The builder hold of port *p*
               is released, and the BMCA withdraws the Announce request of
               port *p*.
============== ================================================================

The parser writes at most one entry every 4 cycles per port. Writes go through
a two-entry buffer and always win the RAM, so a write is never lost and a read
waits at most one cycle behind it.

``rd_ready`` comes from a register. In every cycle a store chooses the builder
it serves in the next cycle from the reads waiting now: its owner if the owner
is reading it, otherwise the next waiting builder round robin. It chooses none
for a cycle in which a buffered write takes the RAM. ``rd_ready`` of that
builder is high in the next cycle whether or not it still reads, so a first
read is accepted one cycle after ``rd_valid`` rises at the earliest, and an
owner that keeps ``rd_valid`` high reads one entry per cycle.

One Announce at a time streams a given store. The first builder whose read is
accepted (round robin among the waiting builders) owns the store until it
changes or releases its hold or its port is reset. You must therefore set the
hold before the first read and release it when the frame ends. A read is
accepted in the cycle in which ``rd_valid`` and ``rd_ready`` are both high, and
``rsp_valid`` with ``rsp_data`` follows exactly two cycles later. Read the first
entries before the frame starts, because another builder can own the store for
the length of a whole Announce.

The Announce TX request names the trace to relay in its body.

============================= ==================================================
Body fields                   Announce sent
============================= ==================================================
``TR_VALID`` = 1              pathTrace of ``TR_LEN`` entries read from slot
                              ``TR_SLOT`` of store ``TR_PORT``, then this
                              instance's own clockIdentity. With ``TR_LEN`` = 0
                              (grandmaster) only the own clockIdentity is sent
                              and nothing is read.
``TR_VALID`` = 0              no pathTrace TLV (``TR_OVERFLOW`` is then set)
============================= ==================================================

The slot named by a request is held without a gap from the post until the
builder releases it after the ``eof`` beat, however long the request waits in
the port's TX arbiter and whatever the domain commits in that time. The relayed
pathTrace is therefore the trace of the moment of posting, like the rest of
the body. A domain reset does not withdraw a posted Announce, which is sent
with the data it was posted with.

Register access
---------------

Registers are 32 bits wide at word-aligned addresses. An access takes the APB
setup cycle and six access cycles, so ``s_apb_pready`` is low in the first five
(five wait states) and ``s_apb_prdata`` and ``s_apb_pslverr`` are valid in the
sixth. A read or write of an address that no register decodes, and a write with
``s_apb_pstrb`` other than 4'hF, completes with ``s_apb_pslverr`` high and has
no effect. An access whose setup cycle or access phase meets a core reset is
not lost: the first cycle after the reset in which ``s_apb_psel`` and
``s_apb_penable`` are high counts as its setup cycle, and the access completes
six cycles later with ``s_apb_pslverr`` high and read data 0, and has no effect.

The access passes through three registers on its way to the decode of a unit,
so no path runs from the APB port into a unit:

============== ===================================================================
Access cycle   Step
============== ===================================================================
setup          ``atw_regs`` registers address, direction and write data
1              the global registers decode the access; the window (address bits
               [15:10]) selects one unit, whose own bus register is loaded
2              the unit decodes its bus register
3 to 5         each unit answers in one of these cycles; ``atw_regs`` collects
               the answers in one read data register
6              ``s_apb_pready`` high with the read data and ``s_apb_pslverr``
============== ===================================================================

Each of the seven shared units and each port has its own bus register, so the
bus fans out from ``atw_regs`` to eleven registers at the default size. A unit
decodes the access in access cycle 2, so a write is in effect from cycle 3 and
a read returns the register as it stands in cycle 2. The global registers do
the same one cycle earlier.

Counters
~~~~~~~~

Counters are 32 bits, saturate at all ones and are cleared by a write of any
value, a write of 0 included. Every counter is marked RC in the tables below. A
read or clear of a peer delay, sync or BMCA counter takes effect in access
cycle 3, and of any other counter in access cycle 2. A read returns every
increment of the cycles before that cycle, and a clear keeps the increment of
its own cycle, so the counter restarts from that increment. No increment is
lost or counted twice. A counter in memory answers in access cycle 5.

A read returns one counter as it stands in that access cycle. No two
counters are read at one instant, so a relation between counters holds between
two reads only if no event counts in between. RX_FRAMES and RX_PTP, for example,
count a frame in the same cycle, and RX_FRAMES is never below RX_PTP. A read of
RX_FRAMES followed by a read of RX_PTP can still show RX_PTP above RX_FRAMES,
by the PTP frames that end between the two reads. When you read counters of
one port while frames arrive, read the one that counts a frame last first (the
port RX counters from the highest address down): then RX_FRAMES is at least
RX_PTP, and RX_PTP at least RX_GOOD plus the eight RX_ERR counters.

The counters of the peer delay, sync and BMCA blocks are kept in one two-port
memory per block when the block has 28 counters or more, and in flops
otherwise. In a Yosys synthesis of the counter store alone, mapped to the
typical IHP library, the macro (52,621 um2 for 64 x 32) with the pending counts
took 1,278 um2 more than flop counters at 24 counters, and 6,570 um2 less at 28
and 16,393 um2 less at 32, which sets the limit. The port counters (RX, TSU, TX
and editor, at most 16 per port) are in flops.

========= ========== ========== ========== ======================================
Block     Counters   2/1/8      4/4/16     8/4/64
========= ========== ========== ========== ======================================
pdelay    10 x NP    flops      64 x 32    256 x 32
sync      10 x ND    flops      64 x 32    64 x 32
BMCA      8 x ND     flops      64 x 32    64 x 32
========= ========== ========== ========== ======================================

A counter in memory has a pending count and a zero flag in flops. Its
increments add to the pending count. A flusher visits the counters in turn, one
a cycle: it reads the memory word, adds the pending count, writes the sum back
and restarts the pending count from the increment of the visit cycle. A read
takes the flusher for one cycle and visits the counter read, so it returns the
memory word plus the pending count. Core reset and a clear set the zero flag
and restart the pending count; while the flag is set, the flusher and a read
take zero in place of the memory word, and the next visit clears the flag. The
memory words need no reset, because a word is used only after the flusher has
written it.

Register accesses reach a unit at most once every seven cycles, so between two
visits of a counter the flusher passes at most *N* + floor(*N* / 6) + 1
cycles, where *N* is the number of counters of the block. A counter takes at
most one increment a cycle, except TX_SYNC and TX_FU, which take one for each
port that takes a request in the cycle (up to NUM_PORTS). The pending count
holds the increments of that many cycles:

========= ========== ================ ================= ==========================
Block     *N*        Visit bound      Most increments   Pending bits
========= ========== ================ ================= ==========================
pdelay    40 (80)    47 (94) cycles   47 (94)           6 (7)
sync      40         47 cycles        47, TX_SYNC and   6, TX_SYNC and TX_FU 8 (9)
                                      TX_FU 188 (376)
BMCA      32         38 cycles        38                6
========= ========== ================ ================= ==========================

Figures in parentheses are for 8/4/64. A bound SystemVerilog checker
(``atw_count_store_chk``) asserts that no pending count overflows, that reads
arrive at least seven cycles apart, and that every read equals a shadow count
kept from the increments and clears.

A level register (``SW_TS_LEVEL``, ``EVENT_LEVEL``) gives the number of entries
its FIFO holds, from 0 to ``FIFO_DEPTH``. An entry that arrives while the level
is ``FIFO_DEPTH`` is dropped and counted, even when software pops the head in
the same cycle, so the level stays at ``FIFO_DEPTH`` during an overflow and
falls by one with each pop after it.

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

=========== ============== ====== ========== =====================================
Offset      Name           Access Reset      Fields
=========== ============== ====== ========== =====================================
0x000       ID             RO     0x41545750 ASCII "ATWP"
0x004       PARAMS         RO     -          [3:0] NUM_PORTS, [7:4] NUM_DOMAINS,
                                             [15:8] FIFO_DEPTH
0x008       SCRATCH        RW     0
0x010       IRQ_STATUS     W1C    0          One bit per source (table below)
0x014       IRQ_ENABLE     RW     0          ``irq`` = OR of status AND enable
0x020       CLOCK_ID_LO    RW     0          clockIdentity [31:0]
0x024       CLOCK_ID_HI    RW     0          clockIdentity [63:32]
0x030       PORT_RESET     RW     0          Bit *p* holds port *p* in reset
0x034       DOM_RESET      RW     0          Bit *d* holds domain *d* in reset
0x040 + 4d  DOM_CFG(d)     RW     see text   [0] ENABLE, [15:8] domainNumber,
                                             [19:16] majorSdoId,
                                             [27:20] minorSdoId
0x050       EPOCHS         RO     0          [4p+3:4p] port epochs (ports 0-7)
0x054       DOM_EPOCHS     RO     0          [4d+3:4d] domain epochs
=========== ============== ====== ========== =====================================

``DOM_CFG(d)`` resets to domainNumber *d*, majorSdoId 1, minorSdoId 0 and
ENABLE clear.

You write ``CLOCK_ID_LO`` first and ``CLOCK_ID_HI`` last. The write of
``CLOCK_ID_HI`` sets the clockIdentity and locks both words until the next core
reset, so later writes to either word are ignored. Until that write no port
sends a PTP message, because no message may carry clockIdentity zero. The TX
requests of every engine wait and are sent once the identity is set. Because
the identity cannot change afterwards, a Pdelay_Resp_Follow_Up always carries
the sourcePortIdentity of its Pdelay_Resp.

The port and domain resets are registered. ``port_rst[p]`` follows
``PORT_RESET[p]`` or a low ``port_link_up[p]`` one cycle later and is high
during core reset. Every unit that uses a port reset (``atw_port``, the three
engines and the pathTrace store) takes ``port_rst`` and the port epochs through
a register of its own, so a port reset takes effect in those units two cycles
after ``PORT_RESET[p]`` is set and ends two cycles after it is cleared, in
all of them in the same cycle. ``dom_rst[d]`` follows ``DOM_RESET[d]`` or a clear
``DOM_CFG(d).ENABLE`` one cycle later. An epoch advances in the cycle in which
its reset rises. The sync engine also takes ``dom_rst`` and the domain epochs
through a register, so it starts and ends a domain reset one cycle after the
other units. Only its offset sample is checked against ``dom_rst`` and the
domain epochs as they arrive, so the sample timing below is that of the other
units. ``IRQ_STATUS`` bits are sticky: an event sets its bit in the
cycle after the event, and if you clear a bit in the same cycle as a new event
on it, the bit stays set.

A write with ``s_apb_pstrb`` other than 4'hF is not passed to any unit. Every
unit answers an internal access one cycle after it sees it, so the data and the
error flag are ready in the third access cycle.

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
9            Descriptor dropped (class full)
10           Announce receipt timeout
11           Domain clock stepped
12           PTSF-unusable raised in any domain
13           PTSF-syncUncertain raised in any domain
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
+0x1C       STEP_DROPPED   RC     0        Counter of servo steps and loads
                                           that were dropped
+0x20       SET_FRAC       RW     0        Operand of CMD, fraction
+0x24       SET_NS         RW     0        [29:0] nanoseconds
+0x28       SET_SEC_LO     RW     0        seconds [31:0]
+0x2C       SET_SEC_HI     RW     0        seconds [47:32]
+0x30       CMD            WO     -        1: load SET as the time, 2: step by
                                           SET as a signed offset, 3: slew by
                                           SLEW_AMOUNT
+0x34       SLEW_RATE      RW     2^26     Largest slew per cycle, 2^-32 ns
+0x38       SLEW_AMOUNT    RW     0        Signed ns to slew; reads 0 until
                                           CMD 3 takes it, then the whole ns
                                           not yet scheduled (rounded down)
+0x3C       STEP_STATUS    RO     0        [3:0] step epoch, [31:16] steps
                                           (saturating)
=========== ============== ====== ======== ====================================

Clock behaviour
~~~~~~~~~~~~~~~

Every cycle the LocalClock adds ``LOCAL_INC`` and each domain clock adds its
effective increment, which is ``INC`` + ``ADJ`` + the slew step it holds. A
seconds rollover is exact: nanoseconds wrap from 999 999 999 to 0 and carry
into seconds in the same cycle. A write to ``INC`` or a servo frequency
command changes the increment from the second cycle after it. A domain reset
does not stop the domain clock, and while a domain is in reset its clock
ignores servo commands.

The step and slew logic is one unit shared by the domain clocks. It visits
one domain per cycle in turn, over four slots (two when ``NUM_DOMAINS`` is 1
or 2), so each domain has its slot every fourth (or second) cycle. The
LocalClock is never stepped or slewed and has no slot. A step or load starts
in its domain's slot, and a slew step is chosen in it.

A step adds a signed offset to the clock. The offset is in the offset-sample
format, so SET (or the servo value) holds signed seconds and nanoseconds in
[0, 10^9). A load sets the clock to the value in SET. In both, nanoseconds of
10^9 and above are carried into the seconds.

A step or load given in cycle *n* (the cycle of the internal register write
or of ``cmd_valid``) starts in the first slot of its domain at or after cycle
*n*, in cycle *n* + *w*. The wait *w* is at most three cycles (one with two
slots). The step is shown from cycle *n* + *w* + 4 onwards. The value shown
is exact: a loaded clock runs as if it had held SET in cycle *n* + *w* + 1,
and a stepped clock is ahead by exactly the offset of the value it would
otherwise show. The step epoch advances and ``irq_event`` bit 11 pulses in
cycle *n* + *w* + 4. The broadcast, the time-of-day outputs and the step epoch
always change in the same cycle.

One step or load is in progress per domain at a time, from its command
until it is shown, its wait for the slot included. A servo step or load is
dropped and counted in ``STEP_DROPPED`` when an APB step or load of the same
domain arrives in the same cycle, or when one is already in progress. An APB
step or load that finds one in progress waits and starts in the first slot
after it ends, so it waits at most three cycles (one) more than the one in
progress. Commands of different domains never delay each other.

A slew of ``SLEW_AMOUNT`` nanoseconds is spread over as many cycles as it
needs. In each slot of its domain the unit chooses the step that the domain
adds in each of the next four cycles (two with two slots): a quarter (half) of
what is left, at most ``SLEW_RATE`` x 2^-32 ns when it runs forward, and at
most the smaller of ``SLEW_RATE`` and half of ``INC`` when it runs back, with
the values of ``SLEW_RATE`` and ``INC`` in the slot. Domain time therefore
never goes backwards. The amount left is reduced by the whole visit's share
when the step is chosen, so ``SLEW_AMOUNT`` reads the whole nanoseconds not
yet scheduled (rounded down), and an amount in whole nanoseconds is taken
exactly. A slew command changes the increment from the fourth to the seventh
cycle after it (the fourth or fifth with two slots). A new slew replaces the
one in progress and a step or load cancels it, each in the cycle it takes
effect, and the step held until then is dropped.

``SNAPSHOT`` copies the LocalClock and every domain clock in the cycle of the
internal write, so all snapshot registers hold values of the same instant.

Other blocks
~~~~~~~~~~~~

The registers of the servo, sync, BMCA, peer delay, monitor, timing I/O and
port blocks are given in the sections below.

.. Unit register sections follow.

Servo registers
~~~~~~~~~~~~~~~

Domain *d* registers are at 0x40 x *d* inside the block, for *d* below
``NUM_DOMAINS``. Thresholds and the gate are in nanoseconds.

=========== ============== ====== ========== ====================================
Offset      Name           Access Reset      Fields
=========== ============== ====== ========== ====================================
+0x00       SERVO_CFG      RW     0x101      [0] ENABLE, [10:8] WINDOW (1, 3 or
                                             5; any other value acts as 1)
+0x04       KP             RW     0x30000    [30:0] proportional gain
+0x08       KI             RW     0x8000     [30:0] integral gain
+0x0C       STEP_THRESHOLD RW     1000       Step threshold, ns
+0x10       FREQ_CLAMP     RW     0x1000000  [30:0] largest adjust, 2^-32 ns
                                             per cycle
+0x14       LOCK_THRESHOLD RW     50         Lock threshold, ns
+0x18       OUTLIER_GATE   RW     0          Outlier gate, ns; 0 turns it off
+0x1C       LIMITS         RW     0x00080008 [15:0] LOCK_COUNT, [31:16]
                                             REJECT_LIMIT (0 never trips)
+0x20       STATUS         RO     0          [1:0] state, [4] PTSF-lossSync,
                                             [5] PTSF-unusable,
                                             [6] PTSF-syncUncertain
+0x24       FREQ_ADJ       RO     0          Adjust last sent, signed
+0x28       LAST_OFFSET_LO RO     0          Last accepted offset, 2^-16 ns,
                                             bits [31:0]
+0x2C       LAST_OFFSET_HI RO     0          bits [63:32], latched by reading
                                             LAST_OFFSET_LO
+0x30       SAMPLES        RC     0          Samples received
+0x34       STALE_DROP     RC     0          Samples dropped for a stale epoch
+0x38       REJECTED       RC     0          Samples rejected by the gate
+0x3C       STEPS          RC     0          Steps commanded
=========== ============== ====== ========== ====================================

RC marks a counter, cleared by a write. The state field uses the encoding of
``ATW_SERVO_*`` (0 free-run, 1 acquire, 2 locked, 3 holdover).

One register of the block is shared by every domain.

=========== ============== ====== ========== ====================================
Offset      Name           Access Reset      Fields
=========== ============== ====== ========== ====================================
0x100       P_HOLD         RW     12000      [23:0] proportional hold, cycles;
                                             0 turns the hold off
=========== ============== ====== ========== ====================================

The three packet timing signal fail flags of a domain are shown together in
``STATUS``.

======================= ==========================================================
Flag                    Meaning
======================= ==========================================================
PTSF-lossSync           No PTP timing messages are received. This is the sync
                        engine's flag (``sync_loss[d]``), set by the Sync receipt
                        timeout and cleared by the next accepted Sync.
PTSF-unusable           The timing signal is received but cannot be used. The
                        servo sets it when ``REJECT_LIMIT`` samples in a row fail
                        the outlier gate, and when a median is large in the
                        locked state (an abnormal timestamp). It clears with the
                        next sample taken into the window.
PTSF-syncUncertain      The Announce of the upstream clock carries
                        synchronizationUncertain, bit 6 of flagField octet 1
                        (byte 7 of the header). This is the BMCA's flag
                        (``sync_uncertain[d]``) for the recorded grandmaster
                        information and clears when that information is aged.
======================= ==========================================================

A rising PTSF-lossSync sets IRQ bit 1 (raised by the sync engine),
PTSF-unusable IRQ bit 12 and PTSF-syncUncertain IRQ bit 13. The BMCA uses all
three flags, as "Port roles" describes.

Servo loop
^^^^^^^^^^

One engine serves every domain and takes one sample at a time, so
``smp_ready`` is low for about 25 cycles plus the multiplier waits after each
sample. A sample for a domain index of ``NUM_DOMAINS`` or more is dropped
uncounted. Every sample is counted in ``SAMPLES`` of its domain. A sample
whose step epoch differs from the domain's step epoch, or whose domain epoch is
stale, is dropped and counted in ``STALE_DROP``. The epochs are checked again
before the window is written and before any command is sent, so a step or a
domain reset while the sample is being processed also drops it. Such a sample
may already have updated ``LAST_OFFSET`` and ``MAX_TE``. Samples are
also dropped, without a further count, in free-run and in holdover while
PTSF-lossSync is set.

The offset *o* of a sample is the clock-format value of the sync engine in
nanoseconds, positive when the domain clock is ahead of the grandmaster. The
servo first forms

  *e* = floor(*o* x 2^16), saturated to a signed 64-bit value,

which is reported in ``LAST_OFFSET`` and sent to the monitor for every accepted
sample.

Sample selector. In the locked state, with ``OUTLIER_GATE`` not zero and the
window not empty, a sample with \|*e* - *m*\| > ``OUTLIER_GATE`` x 2^16, where
*m* is the median found for the previous accepted sample, is rejected and
counted in ``REJECTED``. ``REJECT_LIMIT`` consecutive rejections raise
PTSF-unusable, empty the window and return the servo to acquire. In acquire the
gate is not applied, because the loop is meant to move the offset there, and
this is what lets the servo follow a grandmaster frequency step. PTSF-unusable
(``unusable[d]``) stays high until the next accepted sample. Keep
``LOCK_THRESHOLD`` below ``OUTLIER_GATE``. Otherwise the servo can lock again
before the integrator has settled, and the gate trips over and over. With
``REJECT_LIMIT`` 0 the gate never trips, so a grandmaster frequency step larger
than the gate holds the loop off until you intervene.

An accepted sample replaces the oldest entry of the window, which holds the
last ``WINDOW`` accepted samples. The median *m* is the entry of rank
floor((*k* - 1) / 2) in ascending order of *e*, where *k* is the number of
entries held, so a window that is still filling takes its lower middle entry.
Entries with equal *e* are ranked in an unspecified order, which can change a
step value by less than 2^-16 ns. The window is emptied after every step of the
domain clock (servo or APB), on entry to holdover and free-run, when the gate
trips and when ``SERVO_CFG`` is written.

Step. The median is large when the seconds of its offset are neither 0 nor -1,
or when \|*m*\| > ``STEP_THRESHOLD`` x 2^16. A large median in acquire is
corrected by a clock command STEP whose value is the negated median offset in
full clock format (signed seconds, nanoseconds and fraction), so a domain clock
at 0 s reaches a grandmaster at about 1.7e9 s in one step. The servo then counts
the step, empties its window and waits for samples of the new step epoch. A
large median in the locked state returns the servo to acquire and raises
PTSF-unusable, and the next large median is stepped. With a window of 3 or 5 a
single wild sample does not move the median, so it neither steps nor unlocks.

PI loop. Any other median drives the loop. With *x* the median saturated to the
range -2^47 to 2^47 - 1, *C* = ``FREQ_CLAMP`` and *I* the integrator of the
domain in units of 2^-48 ns per cycle:

  *P* = ``KP`` x *x*

  *I* = min(max(*I* - ``KI`` x *x*, -*C* x 2^16), *C* x 2^16)

  adjust = min(max(floor((*I* - *P*) / 2^16), -*C*), *C*)

All products and sums are exact integers. The adjust, in 2^-32 ns per cycle, is
sent as clock command FREQ with the value sign-extended from bit 31 and is
shown in ``FREQ_ADJ``. A positive offset gives a negative adjust, which slows
the domain clock. The integrator starts at zero and is cleared only in
free-run.

Proportional hold. The proportional term removes the offset of one sample
over one Sync interval, so it must not stay in force when the next sample is
lost, or it corrects the same offset again. When ``P_HOLD`` cycles pass after
a PI sample in acquire or locked without a further PI sample, the servo sends
FREQ with the integral part alone,

  adjust = min(max(floor(*I* / 2^16), -*C*), *C*),

within 16 cycles, shows it in ``FREQ_ADJ`` and keeps it until the next PI
sample. A sample that is dropped, rejected or stepped does not restart the
count, and a write to ``P_HOLD`` takes effect at the next PI sample. The reset
value is about 1.2 Sync intervals at *T* = 9766, which leaves room for the
jitter of a relayed Sync. Scale ``P_HOLD`` with the interval, as you do the
gains.

With *T* the Sync interval in cycles, the loop gains per interval are
``KP`` x *T* / 2^32 and ``KI`` x *T* / 2^32. The defaults give 0.45 and 0.075 at
*T* = 9766 (2^-13 s), a damped loop that takes out the 12 ns per interval of a
100 ppm frequency error, and a ``FREQ_CLAMP`` of 2^24 (about 310 ppm) that
covers two oscillators at opposite 100 ppm limits. If you use a longer
interval, scale ``KP`` and ``KI`` down by the same factor.

The median of a window of 5 lags a moving offset by about two intervals, which
leaves the default gains lightly damped. Halve ``KP`` and ``KI`` when you set
``WINDOW`` to 5.

=========================== ================ ========================= ==================================
Setting (gate 8, lock 5 ns) Frequency step   Intervals to lock again   Make target
=========================== ================ ========================= ==================================
``WINDOW`` 3, default gains -90 ppm          21                        ``make test TEST=servo``
``WINDOW`` 5, gains halved  +90 ppm          41                        ``make test TEST=servo``
``WINDOW`` 5, default gains +90 ppm          208                       ``make test TEST=servo_full_gain``
=========================== ================ ========================= ==================================

Lock. A PI sample with \|*m*\| < ``LOCK_THRESHOLD`` x 2^16 advances a run
counter, and any other PI sample clears it. The counter is also cleared by a
step, on entry to holdover, by a large median in the locked state and by the
gate tripping. Acquire becomes locked when the counter reaches ``LOCK_COUNT``.

=============== ============================================ ===============
State           Left when                                    To
=============== ============================================ ===============
any             the domain is in reset or ``ENABLE`` is      free-run
                clear
free-run        one cycle after it is enabled and out of     acquire
                reset
acquire         the lock counter reaches ``LOCK_COUNT``      locked
acquire, locked PTSF-lossSync is set                         holdover
locked          a median is large, or the gate trips         acquire
holdover        a fresh sample arrives with PTSF-lossSync    acquire
                clear
=============== ============================================ ===============

Holdover keeps the adjust in force and sends no command. The proportional
hold stops on entry, so the adjust kept is the integral-only one whenever
``P_HOLD`` is shorter than the Sync receipt timeout. On return the
window is empty, so the first median is the first fresh sample, and the servo
steps only when that offset is large. Free-run clears the integrator and
sends FREQ with value 0 once on entry, or when the domain reset ends if it
entered through a reset, because the clock ignores commands to a domain in
reset. Every state change of any domain sets IRQ bit 0.

Sync registers
~~~~~~~~~~~~~~

Domain *d* registers are at 0x80 x *d* inside the block, and the port settings
are at 0x200. Intervals and timeouts count ``clk`` cycles.

=========== ==================== ====== ========== ==================================
Offset      Name                 Access Reset      Fields
=========== ==================== ====== ========== ==================================
+0x00       SYNC_CFG             RW     0x3        [0] RELAY_ENABLE, [1] SAMPLE_ENABLE
+0x04       SYNC_INTERVAL        RW     10000000   Grandmaster Sync interval
+0x08       SYNC_LOG_INTERVAL    RW     0xFD       [7:0] logMessageInterval of sent
                                                   Sync and Follow_Up
+0x0C       SYNC_RECEIPT_TIMEOUT RW     30000000   Sync receipt timeout
+0x10       RX_SYNC              RC     0          Sync received on any port
+0x14       RX_FU                RC     0          Follow_Up received on any port
+0x18       DISCARD_STALE        RC     0          Duplicate or stale Sync discarded
+0x1C       FU_NO_MATCH          RC     0          Follow_Up matching no pending Sync
+0x20       RECEIPT_TIMEOUT      RC     0          Sync receipt timeouts
+0x24       TX_SYNC              RC     0          Sync requests taken by the ports
+0x28       TX_FU                RC     0          Follow_Up requests taken
+0x2C       REC_MISMATCH         RC     0          Two-step records discarded
+0x30       SAMPLES              RC     0          Offset samples taken by the servo
+0x34       FU_TIMEOUT           RC     0          Pending Syncs expired
+0x40       RATE_RATIO           RO     0          rateRatio epsilon of the last pair
+0x44       SLAVE_PORT           RO     0          [2:0] slave port, [8] slave port
                                                   present, [9] PTSF-lossSync,
                                                   [10] grandmaster
+0x48       LAST_SEQ             RO     0          [15:0] last accepted sequenceId,
                                                   [16] valid
+0x4C       ONE_STEP_OPER        RO     0          [*p*] oneStepTxOper of port *p*
                                                   in the domain
0x200       ONE_STEP_CFG         RW     0          [*p*] ONE_STEP_TX, oneStepTransmit
                                                   of port *p*, [8 + *p*]
                                                   ONE_STEP_RX, oneStepReceive of
                                                   port *p*
=========== ==================== ====== ========== ==================================

Engine front end
^^^^^^^^^^^^^^^^

The sync and peer delay engines take their work through one front end
(``atw_eng_front``). It reads descriptors from the per-port descriptor stores,
pops records from the per-port queues, takes requests from the engine's own
work sources, and places one item at a time in a register that the engine
reads. The classes of work are
record, descriptor and each work source of the engine. The classes are
granted round robin, and inside the record and descriptor classes the ports
are granted round robin, so a flood on one class or port cannot hold off
another.

=================== ====== ================== ===========================================
Port                Dir    Width              Description
=================== ====== ================== ===========================================
``s_desc_valid``    in     NUM_PORTS          Descriptor waiting, per port
``s_desc_req``      out    NUM_PORTS          Read request, at most one port
``s_desc_grant``    in     NUM_PORTS          Read granted, per port
``s_desc_word_*``   in     per port           Words of the descriptor store
                                              read (valid, data, last, drop)
``s_rec_valid``     in     NUM_PORTS          Record waiting, per port
``s_rec_data``      in     NUM_PORTS x REC_W  Record of each port
``s_rec_ready``     out    NUM_PORTS          Pop, at most one port per cycle,
                                              from a register
``work_req``        in     NUM_WORK           Work source *k* has work, level
``m_item_valid``    out    1                  An item is in the register
``m_item_ready``    in     1                  The engine takes the item
``m_item_kind``     out    NUM_WORK + 2       One-hot: [0] record, [1] descriptor,
                                              [2 + *k*] work source *k*
``m_item_port``     out    log2(NUM_PORTS)    Port of a record or descriptor
``m_item_desc``     out    DESC_W             Descriptor, when kind bit 1 is set
``m_item_rec``      out    REC_W              Record, when kind bit 0 is set
``m_item_stale``    out    1                  The record's port was reset after its pop
``port_rst``        in     NUM_PORTS          Port reset pulse, per port
=================== ====== ================== ===========================================

The register is loaded in every cycle in which it is empty or the engine takes
it, so an engine that is ready in every cycle takes one item per cycle.

Records pass through a two-entry landing buffer, so that ``s_rec_ready`` comes
from a register. In every cycle in which the buffer keeps room for one more
record whatever the engine takes, the front end chooses one port with a
waiting record, round robin, and raises ``s_rec_ready`` of that port alone in
the next cycle. ``s_rec_ready`` high without ``s_rec_valid`` pops nothing. The
port popped in a cycle is not chosen for the next one, because its
``s_rec_valid`` still shows the popped record, so one port is popped at most
every second cycle while the other ports fill the cycles between. The record
class is requested while the buffer holds a record or a record is being
popped, and a record popped into an empty buffer is loaded in its pop cycle
when the record class is granted. The choice of the port adds one cycle
between a record's arrival and its load.

A record can wait in the landing buffer longer than sixteen port reset pulses,
after which its 4-bit port epoch matches the port's again. Each buffer entry
therefore keeps a flag that any ``port_rst`` pulse of its port sets, from the
pop cycle to the load cycle, and the item carries it as ``m_item_stale``. The
engine treats a stale record as one whose port epoch does not match.

When the descriptor class is granted, the front end requests the head
descriptor of the chosen port from the cycle after, writes each word into the
register as it arrives and shows the item in the cycle after the last word. It loads nothing else during the read. A
descriptor with ``desc_word_drop`` is discarded and leaves the register empty.
A descriptor therefore takes *F* = 2 + *N* + *W* cycles before the engine sees
it, with *N* and *W* of the engine's class from the descriptor store. A work item carries
no data, and the engine reads its own state for the work when it takes it. A
work source is not loaded while its item is in the register, including the
cycle in which the engine takes it. An engine whose ``work_req`` is a register
loaded from its next state is therefore never given a work item it has already
served. An engine must still treat a work item with nothing to do as a
one-cycle job.

With *C* = NUM_WORK + 2 classes and *J* the longest time the engine needs from
taking one item to taking the next, one turn of every class takes at most
*R* = *C* x *J* + *F* cycles, and the service bound is:

- a requesting class is loaded before any other class is loaded twice, so it
  is taken within *R* cycles of its request. A class whose request is still
  set after it is taken, such as a work source with more due entries, is
  taken again within *R* cycles of that take, so a request that stays set
  through a flood can last far longer than *R*,
- a waiting descriptor of one port is taken within NUM_PORTS x *R* cycles,
- a waiting record of one port is popped within NUM_PORTS x *R* + 1 cycles,
  and a popped record is loaded within 2 x *R* cycles of its pop.

Each engine states its own *J* and *F*.

Sync engine
^^^^^^^^^^^

One engine serves every domain and port. Its front end has five classes
(*C* = 5): records, descriptors, and the work sources Follow_Up relay, Sync
generation and timers. The engine runs one job at a time.

================= ===============================================================
Module            Contents
================= ===============================================================
atw_sync          Role decode, oneStepTxOper, transmit counts, status words
atw_eng_front     Item selection for the five classes
atw_sync_seq      Sequencer: item decode, pairing and sequence rules, commands
                  to the state modules, sample register
atw_sync_calc     Pair and relay arithmetic, multiplier requests
atw_sync_tx       TX request registers of every port and the body writer
atw_sync_slave    Per domain: valid bits, sequenceId and port of the last accepted
                  and pending Sync, receipt, Follow_Up and grandmaster timers,
                  PTSF-lossSync
atw_sync_relay    Per domain and port: relay entry states, sequenceId and slot
                  counters, the Sync and Follow_Up work picks. Per domain:
                  context ready bit and rateRatio
atw_sync_store    Record memory, working register, record valid bits
atw_sync_regs     Registers and counters
atw_sync_offset   Offset sample, two stages
================= ===============================================================

An item whose job reads records (see Records below) is taken once they are in
the working register, and every other item is taken in the cycle it is offered.
The load of *n* memory words takes *n* + 1 cycles and waits first for the
write-back of the previous job, which is at most 3 cycles. A job starts in the
cycle its item is taken. With *w* = NUM_PORTS + 2, the longest wait for the
shared multiplier, the jobs take:

===================================================== ============ ==============
Job                                                   Words loaded Cycles to the
                                                                   next item
===================================================== ============ ==============
Record                                                0            1
Descriptor that starts no pair                        3            1
Timer                                                 0            1
Sync request, one-step on a relay                     3            1
Other Sync request                                    0            1
Grandmaster Follow_Up                                 1            1
Relayed Follow_Up                                     4            *w* + 11
Pair (a Follow_Up, or a Sync with twoStepFlag clear)  3            3 x *w* + 24
===================================================== ============ ==============

A record waits one more cycle when the word of another relay entry is still
being written back. The longest time from one take to the next is a pair
followed by a 3-cycle write-back and a 4-word load, so *J* = 3 x *w* + 24 + 3 +
5 = 3 x NUM_PORTS + 38 cycles (50 with 4 ports). A descriptor read takes
*F* = 2 + 10 + 12 = 24 cycles, and one turn of the five classes
*R* = 5 x *J* + 24 cycles (274 with 4 ports, 334 with 8). A work source is
served within *R* cycles of its request and, while its request stays set,
within *R* cycles of its previous service. A descriptor of one port is taken
within NUM_PORTS x *R* cycles (1,096 with 4 ports), and a record of one port
is popped within NUM_PORTS x *R* + 1 cycles (1,097 with 4 ports). Inside the Sync
generation and Follow_Up relay sources the entries of all domains and ports
are served round robin, so a due entry is served within
NUM_DOMAINS x NUM_PORTS services of its source. Timers are served lowest domain
first, one timer per service (receipt, then Follow_Up expiry, then
grandmaster), and every timer fires once per deadline.

A Sync or Follow_Up descriptor is dropped only when it arrives while the sync
class of its port already holds ``ATW_CLASS_FIFO_DEPTH`` (4) descriptors, and
it is then counted in RX_DROP_SYNC. Because the head of that class is taken
within NUM_PORTS x *R* cycles, no descriptor is dropped while a port pushes at
most ``ATW_CLASS_FIFO_DEPTH`` of them in any window of ``ATW_CLASS_FIFO_DEPTH``
x (NUM_PORTS x *R* + 1) cycles (4,388 with 4 ports). A faster stream,
such as back-to-back Syncs and Follow_Ups from a 1 Gb/s neighbour, is outside
this guarantee and can lose descriptors while long jobs keep the engine busy.

The work sources and timer flags are registers loaded from the next state, so
no search over all domains and ports and no deadline compare shares a cycle
with the job that uses it.

The descriptor stores take every frame at one beat per cycle whatever the
engine does, so every port keeps line rate. *R* sets only the descriptor rate
that the sync class takes without a drop, four descriptors in every 4,388
cycles (55 us) on each port of a 4-port build.

Records
"""""""

The state that only the engine's own jobs read and write lives in one
single-port memory (``atw_ram_1p``) of 128-bit words:

================= ============ ===================================================
Record            Words        Fields
================= ============ ===================================================
relay entry       1 per domain two-step egress timestamp of the entry's last Sync
                  and port     (LocalClock, or domain time on a grandmaster)
slave             3 per domain sourcePortIdentity of the last accepted Sync, and
                               of the pending Sync its LocalClock and domain
                               ingress times, step epoch and correctionField
upstream context  3 per domain preciseOriginTimestamp, correctionField sum, other
                               Follow_Up TLV fields, upstreamTxTime
================= ============ ===================================================

The memory holds NUM_DOMAINS x (NUM_PORTS + 6) words. That is 40 words with 4
ports and 4 domains and 56 with 8 ports, which the wrapper maps to two
``RM_IHPSG13_1P_64x64_c2_bm_bist`` macros side by side, and 8 words at the
small size, which stay in flip-flops.

A job reads its records into the engine's working register before its item is
taken, one word per cycle, and the working register keeps one record of each
kind. A job that writes a record replaces it whole in the working register,
and the record is written back one word per cycle as soon as the memory is
free, so a write-back overlaps the multiplier waits of a pair. A job that
names a record the working register already holds reads no word and takes the
working register's value, so a record that is still being written back is
never read from memory. No word is read while a write-back is due.

Each record has a valid bit in flip-flops. Core reset clears every bit, a port
reset clears the relay entries of the port, and a domain reset clears every
record of the domain. A write-back sets the bit with its last word only if the
port and domain epochs that the job read at its start are still current. A
read from memory of a record whose bit is clear returns zero, the reset value
of every field. The working register holds the latest value of its records,
and a reset of a record's port or domain clears that copy as well, so a read
from the working register after the reset, or a load that the reset
interrupts, also returns zero. Epochs wrap, so the valid bit and not an epoch
compare decides.

The following state stays in flip-flops, because another unit or the timer
service reads it in every cycle or because a reset must not restart it:

- the relay entry states and grandmaster flags, which the work picks scan,
- the context ready bits and rateRatio (``dom_rate_ratio``),
- the last accepted and pending sequenceId, their valid bits and the pending
  Sync's port, which a port reset compares,
- the receipt, Follow_Up and grandmaster deadlines, so a Sync taken in the
  cycles before its receipt deadline restarts the timer in the same cycle,
- the Sync sequenceId and slot counters, which continue across a port or
  domain reset, so a neighbour does not discard the next Syncs as stale,
- the TX request registers, which the ports read in every cycle.

A pending Sync is always the last accepted one, so it keeps no sequenceId or
sourcePortIdentity of its own.

Slave port
""""""""""

The slave port of a domain is the lowest-numbered port whose role is SLAVE.
Sync and Follow_Up are used only when they arrive on the slave port of a
domain that is not grandmaster. Messages from other ports are counted in
``RX_SYNC`` or ``RX_FU`` and otherwise ignored. One-step and two-step Syncs are
both received.

Pairing rules on the slave port:

- A Sync is stale when the last accepted sequenceId is valid, the Sync has the
  same sourcePortIdentity, and (seq - last) mod 2^16 is 0 or at least 2^15. A
  stale Sync is counted in ``DISCARD_STALE`` and changes nothing else, and in
  particular it does not restart the receipt timer.
- Any other Sync is accepted. It becomes the last accepted sequenceId and
  sourcePortIdentity, replaces a pending Sync, restarts the receipt timer and
  clears PTSF-lossSync. A Sync from a new sourcePortIdentity is always accepted,
  one-step or two-step.
- A Follow_Up pairs with the pending Sync when its sequenceId, its
  sourcePortIdentity and its port are equal to the Sync's. Any other Follow_Up
  is counted in ``FU_NO_MATCH``. A Follow_Up that arrives after the next Sync
  therefore matches nothing, and this holds when that next Sync is one-step,
  because a one-step Sync leaves no pending Sync.
- A pending Sync expires when its Follow_Up has not come within
  ``SYNC_INTERVAL`` cycles after the Sync was accepted, and the expiry is
  counted in ``FU_TIMEOUT``. This keeps the Follow_Up of a restarted neighbour,
  whose repeated Sync was discarded as stale, from completing the old Sync.
- A Sync with twoStepFlag clear is treated as a Sync paired at once with a
  Follow_Up of correctionField zero, taking the origin and TLV fields from the
  Sync.
- The receipt timer also restarts when the slave port appears or changes. When
  it expires, PTSF-lossSync (``sync_loss[d]``) is set, ``RECEIPT_TIMEOUT`` is
  counted, interrupt bit 1 is raised if the flag was clear, and the stored
  sequenceId, the pending Sync and the upstream context are cleared, so a
  restarted neighbour is accepted by its first Sync and no one-step master port
  relays old information. The flag is also cleared while the domain has no
  slave port or is grandmaster.

With *n* the neighborRateRatio epsilon and *D* the meanLinkDelay of the slave
port (2^-16 ns, the low 48 bits used as the multiplier operand), and *c* the
cumulativeScaledRateOffset of the Follow_Up, a pair gives:

- rateRatio epsilon *r* = *c* + *n* + floor(*c* x *n* / 2^41), saturated to 32
  bits
- *D'* = *D* - floor(*D* x *n* / 2^41), the link delay in LocalClock time, so
  upstreamTxTime = Sync LocalClock ingress - *D'*
- offset = domain ingress time - (preciseOriginTimestamp + Sync correctionField
  + Follow_Up correctionField + *D* + floor(*D* x *c* / 2^41))

The offset sample carries the clock-value format with signed seconds, the
nanoseconds in [0, 10^9) and the fraction bits below 2^-16 ns zero. It is
sent with the step epoch of the Sync's domain timestamp and the domain epoch.
No sample is made when ``SAMPLE_ENABLE`` is clear, when that step epoch is no
longer the domain's, when the preciseOriginTimestamp nanoseconds are 10^9 or
more, when the sum of corrections and link delay is 2^29 ns or more in
magnitude, or when the previous sample has not been taken yet. A waiting sample
is withdrawn (``smp_valid`` falls without ``smp_ready``) in the cycle after the
one in which its step epoch or domain epoch goes stale, because ``smp_valid``
comes from a register. A sample taken in that one cycle is stale, and the
servo drops it and counts it in ``STALE_DROP``.

A pair also publishes the upstream context of the domain: *r* (also on
``dom_rate_ratio`` and in ``RATE_RATIO``), the preciseOriginTimestamp, the sum
of the Sync and Follow_Up correctionFields, the other Follow_Up information TLV
fields and upstreamTxTime. upstreamTxTime is kept as a timestamp, which is
exact while *D'* is below one second.

Relay
"""""

When ``RELAY_ENABLE`` is set, accepting a Sync on the slave port posts a Sync
on every port whose role in the domain is MASTER and whose asCapable is set.
Each domain and port has its own sequenceId counter, which starts at 1 after a
core reset. A port with oneStepTxOper clear sends a two-step Sync at once.
Its Follow_Up is posted when both the Sync's egress record and the upstream
context of the accepted Sync are in, with these fields:

========================== =================================================
Field                      Value
========================== =================================================
sequenceId                 the port's own Sync sequenceId
preciseOriginTimestamp     received
correctionField            Sync and Follow_Up correctionField + *R* +
                           floor(*R* x *r* / 2^41), where *R* = egress
                           LocalClock time - upstreamTxTime
cumulativeScaledRateOffset *r*
other TLV fields           received
========================== =================================================

A port with oneStepTxOper set sends a one-step Sync once the upstream context
of the accepted Sync is in, which is when a one-step Sync has been processed
or a two-step Sync's Follow_Up has been paired. If the Follow_Up never comes,
that port sends no Sync for it. The TX request carries:

========================== =================================================
Request field              Value
========================== =================================================
``ATW_Q_ONE_STEP``         1, with twoStepFlag clear
``ATW_Q_ORIGIN_NOW``       0
correctionField (slot)     Sync and Follow_Up correctionField
``ATW_Q_REF``              upstreamTxTime (LocalClock)
``ATW_Q_RATE``             *r*
body                       received preciseOriginTimestamp,
                           cumulativeScaledRateOffset *r*, other TLV fields
                           received
========================== =================================================

The editor then sets correctionField = that correctionField + (departure -
``ATW_Q_REF``) x (1 + ``ATW_Q_RATE`` x 2^-41), the value a two-step port puts
in its Follow_Up. oneStepTxOper is taken when the Sync is requested, so a
change of the setting applies from the next Sync. A newer accepted Sync
abandons the Syncs and Follow_Ups of the previous one that have not been
posted, and their records are then counted in ``REC_MISMATCH``.

Grandmaster
"""""""""""

While ``is_gm[d]`` is set, a Sync is posted on every master port with
asCapable set at deadlines spaced ``SYNC_INTERVAL`` cycles apart. On a port
with oneStepTxOper clear the Sync is two-step, and its Follow_Up carries the
whole nanoseconds of the record's domain egress timestamp in
preciseOriginTimestamp, the sub-nanosecond part in correctionField, and zero in
the TLV fields. On a port with
oneStepTxOper set the Sync is one-step, with ``ATW_Q_ONE_STEP`` and
``ATW_Q_ORIGIN_NOW`` set, zero in the correctionField, ``ATW_Q_REF``,
``ATW_Q_RATE`` and the body, so the editor writes the origin from the domain
clock at departure. No record is waited for and no Follow_Up is sent.

The deadlines lie on a fixed grid. The first one is the cycle in which
``is_gm[d]`` rises, and each later one is the previous deadline plus
``SYNC_INTERVAL``, so a late Sync does not delay the next one. The Sync request
of domain *d* is offered to the port (``txq_valid``) at most
(2 x *d* + 2 + NUM_DOMAINS x NUM_PORTS) x 5 x *J* + 2 cycles after its
deadline. This allows one timer service for its own tick and for every timer
that can be due ahead of it, which is two per lower domain (receipt or
grandmaster, and Follow_Up expiry) and its own Follow_Up expiry, and then one
Sync generation service for every domain and port. For the highest domain the
bound is (2 x NUM_DOMAINS + NUM_DOMAINS x NUM_PORTS) x 5 x *J* + 2 cycles
(6,002 with 4 ports and 4 domains). It holds while every Sync interval and
timeout of the instance is longer than the bound. The frame then waits at the
port as described in Egress requests and frames. The grid restarts only when a
deadline is served a whole interval or more late, and the next deadline is
then the service cycle plus ``SYNC_INTERVAL``.

One-step settings
"""""""""""""""""

oneStepTxOper of port *p* in domain *d* is ``ONE_STEP_TX[p]`` and the
neighbour's oneStepReceiveCapable flag, which the BMCA takes from the flags of
the message interval request TLV it receives. ``ONE_STEP_RX[p]`` is this
port's oneStepReceive setting, which the BMCA sends in that flag. A port
receives one-step Sync whatever its settings.

====================== ====== ================================ ======================================
Signal                 Dir    Width                            Description
====================== ====== ================================ ======================================
``one_step_rx_cfg``    out    NUM_PORTS                        ``ONE_STEP_RX``, to the BMCA
``nbr_one_step_rx``    in     NUM_DOMAINS x NUM_PORTS          Neighbour's oneStepReceiveCapable,
                                                               bit *d* x NUM_PORTS + *p*
``dom_rate_ratio``     out    NUM_DOMAINS x 32                 rateRatio epsilon per domain, to the
                                                               editor
====================== ====== ================================ ======================================

Records and resets
""""""""""""""""""

Every Sync request carries the handle {slot, domain, Sync, sync engine}, where
the 4-bit slot counts the Syncs of that domain and port. A record is used only
when its handle, sequenceId, port epoch and domain epoch match the two-step
Sync the port is waiting for. Any other record routed to the engine, including
one of a one-step Sync, is popped and counted in ``REC_MISMATCH`` of the domain
in its handle. A port waits for the record of its Sync until the next Sync of
the domain replaces it.

A port reset drops the port's relay state and its waiting TX requests in every
domain, and the pending Sync and stored sequenceId of every domain whose last
Sync came from that port. A domain reset clears the domain's sequence, pending
Sync, upstream context, rateRatio and PTSF-lossSync. A write to
``SYNC_INTERVAL`` takes effect after the next grandmaster Sync. You must set
``SYNC_INTERVAL`` in a slave domain as well, because it also sets the
Follow_Up expiry.

BMCA registers
~~~~~~~~~~~~~~

Domain *d* registers are at 0x80 x *d* inside the block. Intervals and
timeouts count ``clk`` cycles and must be below 2^31. A lowered interval or
timeout takes effect at once, a raised one when the running wait ends.

=========== =================== ====== ========== ==================================
Offset      Name                Access Reset      Fields
=========== =================== ====== ========== ==================================
+0x00       BMCA_CFG            RW     0          [0] GM (this instance is the
                                                  grandmaster of the domain),
                                                  [1] SIG_ENABLE, [2] AUTO
                                                  (roles from the data-set
                                                  comparison), [3] SIG_REQUIRED
                                                  (a port needs a gPTP-capable
                                                  neighbour)
+0x04       PRIORITY            RW     0xF8F8     [7:0] priority1, [15:8] priority2
+0x08       CLOCK_QUALITY       RW     0xF8FE4100 [31:24] clockClass,
                                                  [23:16] clockAccuracy,
                                                  [15:0] offsetScaledLogVariance
+0x0C       PORT_ROLE           RW     0          [2p+1:2p] role of port *p*:
                                                  0 disabled, 1 master, 2 slave,
                                                  3 passive
+0x10       ANN_INTERVAL        RW     80000000   Announce transmit interval
+0x14       ANN_LOG_INTERVAL    RW     0          [7:0] logMessageInterval sent
                                                  in Announce
+0x18       ANN_RECEIPT_TIMEOUT RW     240000000  Announce receipt timeout
+0x1C       STEPS_REMOVED_LIMIT RW     255        [15:0] an Announce with
                                                  stepsRemoved at or above it is
                                                  discarded
+0x20       TIME_SOURCE         RW     0x08A00025 [15:0] currentUtcOffset,
                                                  [23:16] timeSource, [31:24]
                                                  flags octet 1 (leap61 in bit 24
                                                  to frequencyTraceable in bit 29)
+0x24       SIG_INTERVAL        RW     80000000   Signaling transmit interval
+0x28       SIG_LOG_INTERVAL    RW     0          [7:0]
                                                  logGptpCapableMessageInterval
+0x2C       ROLE_STATUS         RO     0          [2p+1:2p] role in force on
                                                  port *p*
+0x30       GM_INFO             RO     0          [0] valid, [3:1] port it was
                                                  received on, [4] PTSF-lossSync,
                                                  [5] PTSF-unusable,
                                                  [6] PTSF-syncUncertain,
                                                  [15:8] priority1,
                                                  [23:16] priority2
+0x34       GM_QUALITY          RO     0          As CLOCK_QUALITY
+0x38       GM_ID_LO            RO     0          grandmasterIdentity [31:0]
+0x3C       GM_ID_HI            RO     0          grandmasterIdentity [63:32]
+0x40       GM_STEPS_REMOVED    RO     0          [15:0] stepsRemoved as received
+0x44       GM_TIME_SOURCE      RO     0          As TIME_SOURCE, as received
+0x48       NBR_STATUS          RO     0          [p] neighbour gPTP-capable,
                                                  [8+p] neighbour
                                                  oneStepReceiveCapable,
                                                  [16+p] port demoted by PTSF
+0x4C       SIG_RECEIPT_TIMEOUT RW     720000000  gPTP-capable receipt timeout
+0x60       RX_ANNOUNCE         RC     0          Announces received
+0x64       DISCARD_STEPS       RC     0          Discarded for stepsRemoved
+0x68       DISCARD_OWN         RC     0          Discarded, sent by this instance
+0x6C       DISCARD_LOOP        RC     0          Discarded, own clockIdentity in
                                                  the pathTrace
+0x70       ANN_TIMEOUT         RC     0          Announce receipt timeouts
+0x74       TX_ANNOUNCE         RC     0          Announces queued
+0x78       RX_SIGNALING        RC     0          Signaling messages received
+0x7C       TX_SIGNALING        RC     0          Signaling messages queued
=========== =================== ====== ========== ==================================

RC marks a counter, cleared by a write. The GM_* registers show the
grandmaster information recorded from the slave port, and GM_INFO bit 0 is
clear when nothing is recorded.

Port roles
^^^^^^^^^^

By default the port roles come from external port configuration. ``AUTO``
clear is externalPortConfigurationEnabled TRUE of IEEE Std 802.1AS-2020, and
the field of port *p* in ``PORT_ROLE`` is that port's desiredState. You write
``PORT_ROLE`` and the ``GM`` flag of each domain. The role in force, which
drives the sync engine and ``ROLE_STATUS``, is the configured role, with these
exceptions:

- a port in reset, a port whose asCapable is false and every port of a domain
  in reset are disabled,
- with ``SIG_REQUIRED`` set, a port whose neighbour is not gPTP-capable in the
  domain (``NBR_STATUS``) is disabled,
- only the lowest-numbered port configured as slave that the exceptions above
  leave enabled is slave, and any further slave port of the domain is passive.

The sync engine therefore sends nothing on a disabled port. It takes the role
in force through a register, so it follows a role change one cycle after
``ROLE_STATUS``. The ``GM`` flag in force is not delayed. The PTSF flags do not
change a configured role, so with external configuration you choose
another slave port yourself. A change of any role in force sets IRQ bit 3.

With ``AUTO`` set the domain chooses its roles and its grandmaster by the
data-set comparison of IEEE Std 802.1AS-2020, 10.3.5. ``PORT_ROLE`` then only
disables a port (value 0), and ``GM`` is ignored. Each qualified Announce on an
enabled port is stored as that port's priority vector, and the vectors are
compared as one unsigned number in the standard's order: priority1,
clockClass, clockAccuracy, offsetScaledLogVariance, priority2,
grandmasterIdentity, stepsRemoved, sourcePortIdentity and the receiving port.
The lowest vector wins. If its system identity is lower than the domain's own
(``PRIORITY``, ``CLOCK_QUALITY`` and ``CLOCK_ID``), its port is the slave port
and this instance is not grandmaster. Every other enabled port is passive when
its stored vector is lower than the vector this instance would send there, and
master otherwise.

The choice of the slave port also uses the packet timing signal fail flags.
Two bits are placed above the vector for the search of the lowest vector, and
not for the passive and master decision:

1. Demoted. When PTSF-lossSync or PTSF-unusable of the domain rises, the port
   that is slave at that moment is demoted (``NBR_STATUS`` bit 16 + *p*). A
   demoted port is not chosen while another stored vector qualifies. The port
   is restored when it has left the slave role and is chosen again as slave
   with both flags clear, and when its vector is removed, its port or domain is
   reset or ``AUTO`` is cleared. The port is not demoted when the rise is the
   first one of either flag since the chosen grandmasterIdentity changed and
   PTSF-lossSync is clear, because a locked servo raises PTSF-unusable when it
   meets the time of a new grandmaster. This instance counts as the previous
   grandmaster when it had no slave port. The excuse lapses
   ``ANN_RECEIPT_TIMEOUT`` cycles after the change. A servo that was not locked
   at the change raises no flag then, and its first PTSF-unusable after that
   time demotes the port.
2. Uncertain. The synchronizationUncertain flag of the stored Announce. A port
   whose neighbour sends it is chosen only when no port without it qualifies.

A demoted or uncertain port is still chosen when it holds the only qualified
vector, so the domain keeps the source it has rather than none.

The stored vectors are kept in a single-port SRAM (``atw_ram_1p`` with
``FORCE_MACRO`` set, so four 64 x 64 macros at every size), where a store
takes the port ahead of the sweep. They are swept continuously, one port per
cycle, and roles follow a new Announce within two sweeps of ``NUM_DOMAINS`` x
``NUM_PORTS`` cycles. The sweep takes the domains in turn and the ports of a
domain in order, so one comparison datapath serves every port and domain. It
keeps the running best of the domain being swept, and for each domain the
system identity, stepsRemoved and port of the vector chosen by its last sweep.
A new slave port records its grandmaster information, and relays,
from its next Announce. The comparison does not treat priority1 255
(not grandmaster-capable) or clockClass 255 specially, takes no part in
external port configuration of single ports and does not use the received
announce interval, and a port that ``PORT_ROLE`` disables keeps its stored
vector until the receipt timeout removes it.

Announce receipt
^^^^^^^^^^^^^^^^

Every Announce is counted in ``RX_ANNOUNCE`` and then qualified as IEEE Std
802.1AS-2020, 10.3.11, requires. It is discarded and counted, in this order of
precedence, when its sourcePortIdentity carries ``CLOCK_ID`` (``DISCARD_OWN``),
when its stepsRemoved is at or above ``STEPS_REMOVED_LIMIT``
(``DISCARD_STEPS``), and when its pathTrace contains ``CLOCK_ID``
(``DISCARD_LOOP``). The loop check uses TR_OWN_ID of the descriptor, which the
parser sets when any pathTrace entry, stored or not, equals ``CLOCK_ID``. A
qualified Announce on a slave port replaces the recorded grandmaster
information of its domain (flagField octet 1 included), commits its pathTrace
slot to the domain and restarts the receipt timeout of that port. Every other
Announce only releases its slot. A descriptor with a stale port epoch is
dropped uncounted and leaves the slot alone, because the port reset has
already freed it. An Announce of a domain that is in reset, or whose domain
epoch changed after its receipt, is dropped uncounted too, because the
domain reset clears what it would update.

The BMCA reads one Announce or Signaling descriptor at a time, with the ports
in round robin, into its own register and evaluates it in the cycle after the
last word. It requests the next descriptor in the cycle of that last word, and
the grant comes one cycle after the request at the earliest, so reads follow
each other every 7 + *W* cycles (*W* at most 17). A descriptor at the head of
a port's announce class is granted within NUM_PORTS x 24 cycles (96 with 4
ports, 192 with 8). A port whose frames are all Announce or Signaling sees no
other wait (*W* = 0), so the BMCA serves every port within NUM_PORTS x 7
cycles (28 with 4 ports, 56 with 8). That is below the 63 cycles
between the shortest Signaling frames at 1 Gb/s, so an Announce and Signaling
flood at line rate on every port drops nothing. At one beat per cycle the
shortest Signaling frames are 39 cycles apart, which 4 ports still meet and 8
ports do not, so such a flood on every port of an 8-port build can fill the
announce class and is counted in RX_DROP_ANNOUNCE.

The receipt timeout runs on slave ports only (with ``AUTO``, on every port with
a stored vector, which a timeout removes), once per loss: after
``ANN_RECEIPT_TIMEOUT`` cycles without a qualified Announce, ``ANN_TIMEOUT`` is
counted and IRQ bit 10 is set. If the recorded information came from that port
it is aged, which clears GM_INFO bit 0 and releases the committed trace. The
same ageing happens when PTSF-lossSync of the domain rises, on a domain reset,
and when the port the information came from is reset or is no longer a slave
port.

The timeout restarts when the Announce is evaluated, and a sweep that visits
every domain and port at least once in 2 x NUM_DOMAINS x NUM_PORTS cycles
checks it. The evaluated descriptor and the sweep share one datapath for the
receipt timeouts of every port and domain, which visits one of them per cycle,
so the sweep pauses in the cycle a descriptor is evaluated. ``ANN_TIMEOUT`` is therefore counted between ``ANN_RECEIPT_TIMEOUT``
and ``ANN_RECEIPT_TIMEOUT`` + 2 x NUM_PORTS x (NUM_DOMAINS + 1) + 1 cycles
after the push of the last qualified Announce (41 cycles over the timeout with
4 ports and 4 domains).

Announce and Signaling transmit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every ``ANN_INTERVAL`` cycles each master port of the domain is sent one
Announce with its own sequenceId per port and domain. As grandmaster the
Announce carries ``PRIORITY``, ``CLOCK_QUALITY``, ``TIME_SOURCE``, ``CLOCK_ID``
and stepsRemoved 0, and its pathTrace is this instance's own clockIdentity. As
a relay it carries the recorded information with stepsRemoved plus one, the
received flagField octet 1 and the committed pathTrace. The relay therefore
passes synchronizationUncertain on. As grandmaster the octet is
``TIME_SOURCE`` [31:24], where bit 30 is synchronizationUncertain. A relay with
no recorded information sends nothing. If the received trace overflowed or
could not be stored, the relayed Announce has no pathTrace TLV. Once its
interval has elapsed, an Announce is queued within ``NUM_DOMAINS`` x
``NUM_PORTS`` cycles, or later if the port's previous Announce request has not
yet been taken. The transmit scanner visits one port of one domain per cycle
and checks the Announce and Signaling intervals of a domain at its first port,
with one datapath for every domain.

With ``SIG_ENABLE`` set, every port not in reset is sent two Signaling
messages every ``SIG_INTERVAL`` cycles, addressed to all ports and with
consecutive sequenceIds:

1. the gPTP-capable TLV (organizationSubType 4), with
   logGptpCapableMessageInterval from ``SIG_LOG_INTERVAL``,
2. the message interval request TLV (organizationSubType 2), with
   linkDelayInterval, timeSyncInterval and announceInterval of -128 (no
   change) and the flags below.

When ``one_step_rx_cfg[p]`` changes, an extra message interval request is
queued on port *p* in every domain with ``SIG_ENABLE`` set.

==== ======================== =====================================================
Bit  Flag                     Value sent
==== ======================== =====================================================
0    computeNeighborRateRatio 1
1    computeMeanLinkDelay     1
2    oneStepReceiveCapable    ``one_step_rx_cfg[p]``, the oneStepReceive setting of
                              the port in the sync engine
==== ======================== =====================================================

Signaling receipt
^^^^^^^^^^^^^^^^^

Every Signaling message with a current port and domain epoch is counted in
``RX_SIGNALING``. One from ``CLOCK_ID`` changes nothing else. For the others,
per domain and port:

- A gPTP-capable TLV sets neighborGptpCapable and restarts its receipt timeout
  of ``SIG_RECEIPT_TIMEOUT`` cycles. The reset value is 9 intervals of 1 s, the
  default gPtpCapableReceiptTimeout. When the timeout expires,
  neighborGptpCapable and the neighbour's oneStepReceiveCapable are cleared.
- A message interval request TLV copies its oneStepReceiveCapable flag (bit 2)
  into ``nbr_one_step_rx[d x NUM_PORTS + p]``.

``nbr_one_step_rx`` is therefore the flag last received from the neighbour in
that domain and on that port, and it is cleared by a port reset, by a domain
reset and by the gPTP-capable receipt timeout. ``NBR_STATUS`` shows both bits.
The sync engine drives ``one_step_rx_cfg`` from its oneStepReceive setting
and reads ``nbr_one_step_rx`` to form oneStepTxOper.

Peer delay registers
~~~~~~~~~~~~~~~~~~~~

Global registers are at 0x000 and port *p* registers at 0x100 + 0x40 x *p*
inside the block. Intervals and timeouts count ``clk`` cycles.

=========== ================== ====== ========== ====================================
Offset      Name               Access Reset      Fields
=========== ================== ====== ========== ====================================
0x000       PD_CFG             RW     1          [0] ENABLE
0x004       PD_INTERVAL        RW     80000000   Pdelay_Req interval
0x008       PD_LOG_INTERVAL    RW     0          [7:0] logMessageInterval of
                                                 Pdelay_Req
0x00C       PD_TIMEOUT         RW     40000000   Response timeout
0x010       PD_NRR_WINDOW      RW     4          [7:0] exchanges per rate window
0x014       ALLOWED_LOST       RW     9          [7:0] lost exchanges in a row
                                                 that clear asCapable
0x018       MULTI_RESP_LIMIT   RW     3          [7:0] multiple-responder exchanges
                                                 in a row that block the port
0x01C       PD_PAUSE           RW     4000000000 Pause after the block
0x020       PD_DELAY_THRESH    RW     800        meanLinkDelay threshold, ns
0x024       PD_GATE            RW     100        Outlier gate, ns; 0 turns it off
0x028       PD_GATE_LIMIT      RW     4          [7:0] outliers in a row that
                                                 re-seed
0x02C       PD_SELECT          RW     0x100      [0] MIN (0 median, 1 minimum),
                                                 [10:8] WINDOW, 1 to 7 (0 acts
                                                 as 1)
+0x00       MEAN_LINK_DELAY_LO RO     0          meanLinkDelay, 2^-16 ns, [31:0]
+0x04       MEAN_LINK_DELAY_HI RO     0          [63:32], latched by reading
                                                 MEAN_LINK_DELAY_LO
+0x08       NRR                RO     0          neighborRateRatio epsilon
+0x0C       STATUS             RO     0          [0] asCapable, [1] delay valid,
                                                 [2] ratio valid, [3] blocked,
                                                 [4] paused, [15:8] lost in a
                                                 row, [23:16] multiple-responder
                                                 exchanges in a row, [31:24]
                                                 outliers in a row
+0x10       TX_REQ             RC     0          Pdelay_Req taken by the port
+0x14       RX_RESP            RC     0          Pdelay_Resp received
+0x18       RX_RESP_FU         RC     0          Pdelay_Resp_Follow_Up received
+0x1C       LOST               RC     0          Exchanges timed out
+0x20       MULTI_RESP         RC     0          Multiple-responder events
+0x24       RX_REQ             RC     0          Pdelay_Req received
+0x28       TX_RESP            RC     0          Pdelay_Resp taken by the port
+0x2C       OUTLIER            RC     0          Exchanges counted as outliers
+0x30       REC_MISMATCH       RC     0          Two-step records discarded
+0x34       REQ_REPEAT         RC     0          Repeated Pdelay_Req ignored
+0x38       PORT_CFG           RW     0          [0] ONE_STEP, answer Pdelay_Req
                                                 with a one-step Pdelay_Resp
=========== ================== ====== ========== ====================================

RC marks a counter, cleared by a write. A counter that is cleared in the cycle
of an increment restarts from the increment.

Peer delay engine
^^^^^^^^^^^^^^^^^

One engine runs the initiator and the responder of every port on CMLDS
(majorSdoId 2, domainNumber 0). It takes its work through the engine front end
with one work source, the port timers (request, response timeout and pause),
so its classes are record, descriptor and timer. The engine takes one item in
every cycle (*J* = 1), and inside the timer class it serves the ports with a
due timer round robin. A descriptor read takes *F* = 2 + 7 + 15 = 24 cycles,
so one turn of the three classes takes *R* = 27 cycles. Every descriptor and
timer event of a port is therefore taken within NUM_PORTS x 27 cycles (108
with four ports), and every record popped within NUM_PORTS x 27 + 1 cycles. A
port whose frames are all Pdelay messages waits only for the grant, one cycle
after its request, and the turn is then 13 cycles. At 1 Gb/s Pdelay frames of
one port are at least 54 cycles apart, so a Pdelay flood at line rate on every
port of a 4-port build (52 cycles per round) drops nothing. An 8-port build
needs 104 cycles per round and can drop under such a flood, counted in
RX_DROP_PDELAY. A
completed exchange is handed to a calculator, which takes one exchange at a
time, lowest port first. It reads the exchange and the port's state from the
engine's state memory (see below) and then forms meanLinkDelay, the selected
delay and the ratio in at most 30 cycles plus the multiplier wait.
``ENABLE`` clear stops both halves.
The engine still takes every descriptor at the normal rate and drops it
without counting it, so a Pdelay message received while ``ENABLE`` is clear
counts in the RX counters of its port up to ``RX_GOOD``, and never in
``RX_REQ``, ``RX_RESP`` or ``RX_RESP_FU``. A descriptor that meets a full
pdelay class is still dropped by the ingress checks and counted in
``RX_DROP_PDELAY``, which an 8-port build can see under a flood as it can with
``ENABLE`` set.

Clearing ``ENABLE`` withdraws every Pdelay_Req that its port has not yet
taken, from the cycle in which the write takes effect, and abandons each open
exchange without counting it in ``LOST``. This includes the request that each
port posts when its reset ends after a core reset, which waits for
``CLOCK_ID`` while ``PD_CFG`` still holds its reset value. No Pdelay_Req is
posted while ``ENABLE`` is clear. A withdrawn request was never sent and uses
no sequenceId, so the first request after ``ENABLE`` is set again carries the
sequenceId that follows the last one sent, or 1 when none has been sent since
the core reset. That request falls due at once, as after any write to
``PD_CFG``. A Pdelay_Resp that was posted before ``ENABLE``
was cleared is not withdrawn, and it is sent with its
Pdelay_Resp_Follow_Up.

Initiator. Each port sends a Pdelay_Req every ``PD_INTERVAL`` cycles, the first
one when ``CLOCK_ID`` is set after the core reset, after its port reset, and
after a write to ``PD_CFG`` or ``PD_INTERVAL``. A request sent early after such
a write abandons an exchange that is still open, without counting it in
``LOST``, even one whose last message has arrived but has not been taken. The
port timers see a port reset one cycle late, so the first request after it falls
due in the second cycle after the reset ends. A request that falls due while the
port's last exchange still waits for the calculator is sent when the calculator
has taken it. The sequenceId grows by one per request. The exchange of a request
stays open for ``PD_TIMEOUT`` cycles, which must be shorter than
``PD_INTERVAL``. Its four times are formed as follows, each correctionField
taken in 2^-16 ns:

====== ======================================================================
Time   Source
====== ======================================================================
t1     LocalClock egress timestamp in the record of the port's own Pdelay_Req
t2     requestReceiptTimestamp + correctionField of the Pdelay_Resp, or
       requestReceiptTimestamp alone when twoStepFlag is clear
t3     responseOriginTimestamp + correctionField of the Pdelay_Resp_Follow_Up,
       or t2 + correctionField of a Pdelay_Resp whose twoStepFlag is clear
t4     LocalClock ingress timestamp of the Pdelay_Resp
====== ======================================================================

A Pdelay_Resp belongs to the open exchange when its sequenceId is the
request's and its requestingPortIdentity is {``CLOCK_ID``, *p* + 1}. With
twoStepFlag clear the exchange is complete with that Pdelay_Resp, and no
Pdelay_Resp_Follow_Up is awaited. A Pdelay_Resp_Follow_Up belongs to the
exchange when a two-step Pdelay_Resp has been taken and the sequenceId, the
requestingPortIdentity and the sourcePortIdentity are those of that
Pdelay_Resp. A Pdelay_Resp_Follow_Up that arrives before its Pdelay_Resp is
discarded. The record of t1 must carry the handle {slot, domain 0,
Pdelay_Req, pdelay engine} of the request, its sequenceId and the current
port epoch.

When all four times are in, with intervals in 2^-16 ns and *n* the published
epsilon (0 while no ratio is valid), the exchange gives its own delay

  *d* = floor(((t4 - t1) + floor((t4 - t1) x *n* / 2^41) - (t3 - t2)) / 2)

Selector. The last ``WINDOW`` delays *d* of the port are kept, and the
selected delay *s* is the entry of rank floor((*k* - 1) / 2) in ascending
order (median) or of rank 0 (``MIN`` set), where *k* is the number of entries
held, so a window that is still filling takes its lower middle entry. The
window holds *d* saturated to 48 bits (about +/-2.1 ms). With ``WINDOW`` 1
the selector is off and *s* = *d* exactly. The window is emptied by a port
reset and by a write to ``PD_SELECT``. With ``PD_GATE`` not zero, an exchange whose *d* differs from
*s* by more than ``PD_GATE`` x 2^16 is counted in ``OUTLIER`` and is not used
for neighborRateRatio, because its timestamps would spoil the ratio even where
the median hides its delay.

Outlier gate. Once a delay has been published and ``PD_GATE`` is not zero, a
selected delay *s* that differs from the published one by more than
``PD_GATE`` x 2^16 is counted in ``OUTLIER`` and rejected, so neither the delay
nor the ratio is updated. The ``PD_GATE_LIMIT``-th outlier in a row is counted
and published, which re-seeds the gate. Any published delay clears the count.
An exchange is counted in ``OUTLIER`` at most once. meanLinkDelay is the
published *s*.

neighborRateRatio. The first published exchange after a port reset that is
not an outlier of the selector becomes the reference exchange 0. Every later
such exchange *k* gives

  epsilon = floor((dt3 - dt4) x 2^33 / floor(dt4 / 2^8))

with dt3 = t3[*k*] - t3[0] and dt4 = t4[*k*] - t4[0] in 2^-16 ns, computed on
the shared divider, so the new ratio applies from the next exchange. The
ratio is not updated when dt4 is not between 2^8 and 2^56, when \|dt3 - dt4\|
is 2^46 or more, or when the quotient does not fit 32 bits. Exchange *k*
becomes the new reference when *k* reaches ``PD_NRR_WINDOW``, so a ratio spans
one to ``PD_NRR_WINDOW`` intervals.

A completed exchange, published or not, clears the counts of lost and
multiple-responder exchanges in a row. When an open exchange reaches its
timeout it is abandoned and counted in ``LOST``. A second Pdelay_Resp that
matches the current exchange abandons it and is counted in ``MULTI_RESP`` with
interrupt bit 7. The ``MULTI_RESP_LIMIT``-th such exchange in a row blocks the
port and pauses its requests for ``PD_PAUSE`` cycles. The block is lifted by
the first exchange completed after the pause. Note that a second Pdelay_Resp
that arrives after the exchange has completed is still counted, but the
exchange has already been published.

asCapable of a port is set when ``ENABLE`` is set, the port is not in reset,
a delay and a ratio are valid, meanLinkDelay is at most ``PD_DELAY_THRESH`` x
2^16, fewer than ``ALLOWED_LOST`` exchanges in a row were lost, and the port
is not blocked. It follows these conditions one cycle later, and every change
raises interrupt bit 2.

Responder. Each Pdelay_Req is answered with a Pdelay_Resp that carries the
request's sequenceId, its sourcePortIdentity as requestingPortIdentity, and
logMessageInterval 0x7F. With ``ONE_STEP`` clear the Pdelay_Resp is two-step.
It carries the whole nanoseconds of the request's LocalClock ingress timestamp
t2 in requestReceiptTimestamp and the sub-nanosecond part in correctionField.
When the record of that Pdelay_Resp arrives, a Pdelay_Resp_Follow_Up follows
with its egress timestamp split the same way. With ``ONE_STEP`` set, which is
taken when the request is answered, the Pdelay_Resp request has ``Q_ONE_STEP``
set, twoStepFlag clear, requestReceiptTimestamp = t2 in whole nanoseconds,
``Q_CORR`` = 0, ``Q_REF`` = t2 with its fraction cleared and ``Q_RATE`` = 0, so
the editor writes correctionField = departure - t2, with t2 in whole
nanoseconds and the departure's fraction kept (DR-9). No Pdelay_Resp_Follow_Up
is sent, and a record of a one-step
Pdelay_Resp, if the port pushes one, is popped without a count. A request whose sequenceId and
sourcePortIdentity equal those of the request the port last answered is
ignored and counted in ``REQ_REPEAT``, because two answers to one request give
two turnarounds that the requester cannot tell apart. A request that arrives
while the port has not yet taken the previous Pdelay_Resp is not answered, and
the requester times out.

A record that does not match the request or response the port is waiting for
is popped and counted in ``REC_MISMATCH``. The initiator waits ``PD_TIMEOUT``
cycles for its own record, so ``PD_TIMEOUT`` must exceed the time a record can
spend in the port and the two-step FIFO. That time includes the Pdelay_Req
frame itself, because the record is committed at its end (about 410 cycles at
100 Mb/s), and the test value of 39,062 cycles leaves ample room. Divides wait in a queue of one entry
per port and are issued one at a time.

State memory. The per-port state that only the engine's own jobs use is held
in one single-port RAM (``atw_ram_1p`` with ``FORCE_MACRO`` set) of 8 words of
256 bits per port, which maps to four 64 x 64 SRAM macros at 2, 4 and 8 ports.
The words of a port are grouped into state records, and each record has a
valid bit in flip-flops:

==== ======================================== ================ ==================
Word Contents                                 Written by       Read by
==== ======================================== ================ ==================
0, 1 Selector window: seven delays of 48      Calculator       Calculator
     bits, entries held, write position       write-back
2    Reference exchange 0: t3, its            Calculator       Calculator
     correctionField, t4, exchanges since,    write-back
     reference held
3    Operands of the queued divide            Calculator       Divide queue
                                              write-back
4    t1                                       Record job       Calculator
5    t4, t2, correctionField and twoStepFlag  Pdelay_Resp job  Calculator
     of the Pdelay_Resp
6    t3 and correctionField of the            Pdelay_Resp_FU   Calculator
     Pdelay_Resp_Follow_Up                    job
7    requestingPortIdentity and egress        Record job       Body writer
     timestamp for a Pdelay_Resp_Follow_Up    (responder)
==== ======================================== ================ ==================

A job of the sequencer writes at most one word, in the cycle it takes its
item, and has the RAM port first, so the engine still takes one item in every
cycle and the figures above do not change. The valid bit of words 4 to 7 is
the flag that the same job sets (t1 taken, Pdelay_Resp taken, two-step
Pdelay_Resp_Follow_Up taken, Follow_Up word written). A job sets it only for
an item with the current port epoch. A port reset clears it, and the port's
next Pdelay_Req clears it for words 4 to 6.

The calculator keeps the selector window and the reference exchange of the
port it serves in a working register. As a job starts, it reads words 0 to 2
of the port into that register and words 4 to 6 into its own registers, one
word per cycle. When the working register still holds the port's window and
reference from the job before, only words 4 to 6 are read and the working
register is kept (bypass). The job changes only the working register, and when
it ends the register goes back to words 0 to 2, with the divide operands to
word 3 when the job queued a divide. The write-back sets the valid bits of the
window, the reference and the divide only when the port epoch that the job
read as it started is still current and the port was not reset since, and
the window's only when ``PD_SELECT`` was not written since the push. A core
reset and a port reset clear the valid bits of the port, and a write to
``PD_SELECT`` clears the window valid bit of every port. A read with the valid
bit clear, the bypass included, gives the reset value, that is an empty
window, no reference exchange and no divide. The port epoch wraps, so it never
takes the place of a valid bit.

After the sequencer the RAM port goes to the Follow_Up body read, then the
divide read, then the write-back and last the calculator's reads, one word per
cycle each. The write-back of a job is 3 or 4 words and the reads of the next
are 6 words, or 3 with the bypass, with one more cycle for the last word. At
1 Gb/s the other accesses take the port at most 5 x NUM_PORTS + 1 times in any
54 cycles (the t1 record, the Pdelay_Resp, the Pdelay_Resp_Follow_Up, the
Follow_Up word and its body read of each port, and one divide read), so the
write-back of one job and the reads of the next end within 54 cycles at every
size, and the calculator then needs the 30 cycles above. A
Pdelay_Resp_Follow_Up body goes to its port one cycle after its read, and a
Pdelay_Resp body is taken from flip-flops.

State that another unit reads in every cycle stays in flip-flops: the
published meanLinkDelay, neighborRateRatio and asCapable, the status fields,
the TX request words that a port reads while a request waits, and every
deadline and exchange flag that the timer service compares in every cycle. So
do the identities that a sequencer job compares in the cycle it takes its
item: the sourcePortIdentity of the Pdelay_Resp for the Pdelay_Resp_Follow_Up
and the sequenceId and requestingPortIdentity of the last answered request for
``REQ_REPEAT``.

A port reset clears the port's exchanges, window, results and blocks (the
window, the reference exchange and a queued divide through the valid bits of
their state records) and keeps the registers and counters. The register
defaults suit real-time intervals, so you must write ``PD_INTERVAL`` and ``PD_TIMEOUT`` when you run compressed
intervals.

Monitor registers
~~~~~~~~~~~~~~~~~

=========== ============== ====== ========== ====================================
Offset      Name           Access Reset      Fields
=========== ============== ====== ========== ====================================
0x000       MON_CFG        RW     0          [0] COMPARE_ENABLE, [1] PPS_ENABLE
0x004       MON_PRIMARY    RW     0          [1:0] domain of Global Time
0x008       MON_SECONDARY  RW     1          [1:0] domain of its secondary
0x00C       MON_THRESHOLD  RW     50         [29:0] largest clean difference, ns
0x010       MON_PERSIST    RW     8          [15:0] comparisons in a row beyond
                                             the threshold that raise the fault
                                             (0 acts as 1)
0x014       MON_PERIOD     RW     9766       Cycles between comparisons
0x018       MON_STATUS     RO/W1C 0          [0] FAULT (sticky, write 1 to
                                             clear), [1] ACTIVE, [31:16] run of
                                             comparisons beyond the threshold
0x01C       MON_DIFF       RO     0          Last difference, primary minus
                                             secondary, signed ns, saturated
0x020       MON_FAULTS     RC     0          Times the fault was raised
0x024       MON_COMPARES   RC     0          Comparisons made
0x030       PPS_DOMAIN     RW     0          [1:0] domain measured at 1PPS
0x034       PPS_AVG        RW     0          [3:0] log2 of the edges averaged,
                                             0 to 8 (larger acts as 8)
0x038       PPS_OFFSET     RO     0          Mean offset of the last full set of
                                             edges, signed ns
0x03C       PPS_LAST       RO     0          Offset at the last edge, signed ns
0x040       PPS_EDGES      RC     0          Rising edges measured
0x044       PPS_AVERAGES   RC     0          Means written to PPS_OFFSET
0x100 + 8d  MAX_TE_LO(d)   RC     0          max\|offset\| of domain *d*,
                                             2^-16 ns, bits [31:0]
0x104 + 8d  MAX_TE_HI(d)   RC     0          bits [63:32], latched by reading
                                             MAX_TE_LO(d)
=========== ============== ====== ========== ====================================

Monitor behaviour
^^^^^^^^^^^^^^^^^

Max \|TE\|. Every offset that the servo accepts for domain *d* (the value of
``LAST_OFFSET``) updates ``MAX_TE(d)`` with its magnitude, saturated to
2^63 - 1. A write of any value
to either word clears it. Clear it once the servo has locked, because it also
records the offsets seen during acquisition.

Faulty-bridge comparison. With ``COMPARE_ENABLE`` set, every ``MON_PERIOD``
cycles the clocks of the domains ``MON_PRIMARY`` and ``MON_SECONDARY`` are taken
in the same cycle and their difference is formed to 2^-32 ns. A comparison is
beyond the threshold when the magnitude of the difference is greater than
``MON_THRESHOLD`` ns. ``MON_PERSIST`` such comparisons in a row raise ACTIVE and
the sticky FAULT flag, count ``MON_FAULTS`` and set IRQ bit 4. A comparison
within the threshold clears the run and ACTIVE. A comparison is skipped, with no
effect on the run, when the step epoch of either domain has changed since the
previous comparison, so the first comparison after any step of either clock is
not used. A reset of either domain, or clearing ``COMPARE_ENABLE``, clears the
run and ACTIVE, and the next comparison is skipped as well.

The comparison sees only a fault that reaches one of the two domains, so the
secondary must come over an independent path (another grandmaster or another
slave port). In a clean network the two clocks differ by the difference of
their time errors, which can reach the sum of their magnitudes. You must set
``MON_THRESHOLD`` above the worst clean difference and below the fault to be
flagged minus that difference. The defaults (50 ns, 8 comparisons, one
comparison per 9766 cycles) flag a 100 ns fault within 8 comparisons after the
faulty domain has settled, and give no false alarm while the clean difference
stays below 50 ns. With the per-hop budget of 15 ns for each domain that bound
is guaranteed only for one hop, and further hops depend on the time error
actually reached.

1PPS. With ``PPS_ENABLE`` set, each rising edge of ``pps_in`` (after the
two-stage synchronizer) takes the nanoseconds *n* of domain ``PPS_DOMAIN``. The
value taken is the domain time shown in the cycle that starts one ``clk`` edge
after the first edge that samples ``pps_in`` high, so it lags the pin by 12.5 ns
to 25 ns plus the delay from the pin to the first synchronizer flop, and nothing
compensates for that. The constraints hold that delay to at most 1 ns. The
offset is *n* when *n* is below 5 x 10^8 and *n* - 10^9 otherwise, positive when
the domain clock is ahead of the pulse. With *k* the value of ``PPS_AVG``, the
offsets of 2^k edges are summed and the floor of the sum divided by 2^k is
written to ``PPS_OFFSET``. A step of the measured domain, a reset of it,
clearing ``PPS_ENABLE`` or a write to ``PPS_AVG`` or ``PPS_DOMAIN`` discards a
partial set. No edge is measured or counted while that domain is in reset.

Timing I/O registers
~~~~~~~~~~~~~~~~~~~~

The block holds four periodic outputs, ``NUM_PORTS`` gate-cycle generators and
four event inputs. Times are in the format of the chosen domain clock, and
periods and widths are in nanoseconds.

=================== ============== ====== =========== =================================
Offset              Name           Access Reset       Fields
=================== ============== ====== =========== =================================
0x000 + 0x20 x *k*  OUT_CFG(k)     RW     0           [0] ENABLE, [2:1] domain
0x004 + 0x20 x *k*  OUT_START_NS   RW     0           [29:0] start, nanoseconds
0x008 + 0x20 x *k*  OUT_START_LO   RW     0           start, seconds [31:0]
0x00C + 0x20 x *k*  OUT_START_HI   RW     0           [15:0] start, seconds [47:32]
0x010 + 0x20 x *k*  OUT_PERIOD_LO  RW     10^9        period, ns [31:0]
0x014 + 0x20 x *k*  OUT_PERIOD_HI  RW     0           [1:0] period, ns [33:32]
0x018 + 0x20 x *k*  OUT_WIDTH      RW     10^8        [29:0] high time, ns
0x01C + 0x20 x *k*  OUT_STATUS     RO     0           [0] ARMED, [1] output level
0x080 + 4 x *k*     EVENT_CFG(k)   RW     0           [0] ENABLE, [2:1] domain,
                                                      [3] LOCAL (use LocalClock),
                                                      [31:16] FILTER, cycles
0x090               EVENT_INFO     RO     0           Head of the event FIFO: [0]
                                                      VALID, [7:4] step epoch,
                                                      [9:8] domain, [10] LOCAL,
                                                      [12:11] input. Reading pops
                                                      the head and latches the
                                                      words below.
0x094               EVENT_FRAC     RO     0           [15:0] fraction of a ns
0x098               EVENT_NS       RO     0           [29:0] nanoseconds
0x09C               EVENT_SEC_LO   RO     0           seconds [31:0]
0x0A0               EVENT_SEC_HI   RO     0           [15:0] seconds [47:32]
0x0A4               EVENT_LEVEL    RO     0           Events in the FIFO
0x0A8               EVENT_DROPS    RC     0           Events dropped
0x0AC               REALIGNS       RC     0           Alignments completed
0x100 + 0x20 x *p*  GATE_CFG(p)    RW     0           [0] ENABLE, [2:1] domain
0x104 + 0x20 x *p*  GATE_BASE_NS   RW     0           [29:0] base time, nanoseconds
0x108 + 0x20 x *p*  GATE_BASE_LO   RW     0           base time, seconds [31:0]
0x10C + 0x20 x *p*  GATE_BASE_HI   RW     0           [15:0] base time, seconds [47:32]
0x110 + 0x20 x *p*  GATE_CYCLE     RW     10^9        cycle time, ns
0x114 + 0x20 x *p*  GATE_STARTS    RC     0           Gate starts issued
0x11C + 0x20 x *p*  GATE_STATUS    RO     0           [0] ARMED
=================== ============== ====== =========== =================================

RC marks a counter, cleared by a write.

Periodic outputs and gates
^^^^^^^^^^^^^^^^^^^^^^^^^^

Every periodic output and gate generator produces the start times
*S* = base + *n* x period on its domain, for every integer *n*, where the base
is ``OUT_START`` or ``GATE_BASE`` and the period is ``OUT_PERIOD`` or
``GATE_CYCLE``. A generator runs while its ENABLE is set, its domain exists and
its period is at least 1000 ns. For a 1PPS output you set a period of 10^9 and a
start at a whole second. The output period can be up to 2^34 - 1 ns (about 17
s), the gate cycle up to 2^32 - 1 ns.

Let *T*\ :sub:`c` be the domain time shown in cycle *c* (``tod_*``). The start
*S* belongs to cycle *c* when *T*\ :sub:`c-2` + 25 ns <= *S* < *T*\ :sub:`c-2` +
37.5 ns, which at the nominal increment is the cycle whose clock interval
[*T*\ :sub:`c`, *T*\ :sub:`c` + 12.5 ns) contains *S*. A start that falls up to
1 ns below that window, in the gap a fast domain leaves between the windows of
two cycles, belongs to the cycle as well. In the cycle of a start:

- ``gate_start[p]`` is high for exactly that cycle, with ``gate_phase[p]`` =
  floor((*S* - *T*\ :sub:`c-2` - 25 ns) / 0.78125 ns), the position of the start
  in sixteenths of the cycle (0 for a start in the 1 ns gap),
- ``periodic_out[k]`` goes high, and goes low in the cycle to which
  *S* + ``OUT_WIDTH`` belongs (by the same rule, or the first cycle after it has
  passed). ``OUT_WIDTH`` must be below 10^9, at least 25 ns and at least 25 ns
  below the period, so that an edge and the next never fall in one cycle.

A generator is aligned before it runs. Alignment takes the domain time *T*\
:sub:`0` (nanoseconds, fraction dropped) and, when *T*\ :sub:`0` is past the
base, divides *T*\ :sub:`0` - base, as an 80-bit count of nanoseconds, by the
period through the shared divider. With *r* the remainder, the first start is
*T*\ :sub:`0` + (period - *r*), or *T*\ :sub:`0` + period when *r* is 0, moved
on by whole periods until it is at least 8192 ns after *T*\ :sub:`0`. When the
base is at least 8192 ns ahead of *T*\ :sub:`0`, the first start is the base
itself. A base less than 8192 ns ahead is treated as a start already passed,
so the first start is the first one of the grid at least 8192 ns after
*T*\ :sub:`0`. One alignment engine
serves every generator in turn (lowest index first) and takes at most 82 cycles
plus the divide, so a base of 0 on the PTP timescale (about 1.7 x 10^9 s) works
with any cycle time. This includes its two waits for the edge-time datapath
described below, one for the first start and one for the fall of the first
pulse of a periodic output.

A generator is aligned again when it is enabled, when any of its settings is
written, when its domain clock is stepped (the step epoch changes), and when a
start is found to be already past. Disabling the generator, writing a setting or
a step of its domain also ends a pulse in progress. No start between the event
and the new alignment is produced, except a start that the start rule gives,
from the time before a step, in the first two cycles after it. The first start
after the new alignment is at least 8192 ns after the time taken.

Edge times
^^^^^^^^^^

Each generator holds the time of its next edge and compares it with the domain
time in every cycle. A periodic output also holds the edge after that, so the
fall of a pulse is ready when the pulse starts. The sums that produce these
times are made by one edge-time datapath that every generator shares. It adds
the period to a gate's last start, and the width after a rise or the period
less the width after a fall to an output's last edge, carrying whole seconds.

A generator compares only the low bits of its next edge: nanoseconds modulo
512 and the fraction in 2^-5 ns, against *T*\ :sub:`c-2` + 25 ns in the same
form. Because 10^9 is a multiple of 512, this difference is exact, seconds
rollover included, while the edge is less than 256 ns from
*T*\ :sub:`c-2` + 25 ns. The generator uses it only once the edge is known to
be near, that is less than 270 ns ahead of the domain time. The datapath
checks every generator's next edge in its slot and marks it near from then
on. An edge that follows the edge before it by less than 243 ns is near as
soon as it becomes the next edge. Any other edge is at least 267 ns ahead
when it becomes the next edge, and its slot comes round before it is due.

The datapath visits ``NUM_PORTS`` + 5 slots in turn, one per cycle: one for each
generator, periodic outputs first, and the last for the alignment engine. A
generator asks for a sum when it holds no next edge (a gate, after each start)
or no edge after it (an output, after each edge). It waits at most
``NUM_PORTS`` + 4 cycles for its slot, and the new time is held 5 cycles after
the slot, so the worst-case wait for a sum is ``NUM_PORTS`` + 9 cycles (11, 13
and 17 cycles at 2, 4 and 8 ports). An output whose next edge passes before the
sum arrives takes the sum as its next edge and asks for one more. The near
check of a generator is made in each of its slots, every ``NUM_PORTS`` + 5
cycles, and its result is used 2 cycles after the slot.

Every edge is asked for as soon as the edge one period before it has passed:
the edge before it for a gate, the edge two before it for an output. That edge
passes while it is 24 ns to 37.5 ns ahead of the domain time, so the new edge
has at least one period less 13.5 ns (986.5 ns) of domain time to its window.
The start rule needs an effective increment of at most 13.5 ns, the window and
its slack, because a faster domain leaves starts between the windows, which are
then found to be past. At that increment 986.5 ns is at least 73 cycles, more
than two waits and the two cycles of the compare (36 cycles at 8 ports), so
every edge is in place before its window. The near check sees an edge at least
once while it is 267 ns to 91 ns ahead (13 cycles of at most 13.5 ns), and its
result is in place while the edge is still more than 37.5 ns ahead. The start
rule, the phase and the pulse edges above therefore hold unchanged at up to 8
ports. The event inputs below do not use the datapath.

Event inputs
^^^^^^^^^^^^

Each ``event_in`` pin passes through the two-stage synchronizer and a glitch
filter: the filtered level takes the synchronized level once it has differed
from the filtered level for ``FILTER`` + 1 consecutive cycles, so a pulse of
``FILTER`` cycles or less is ignored. A rising filtered level of an enabled
input is an event. Its timestamp is the time of the chosen domain (or
LocalClock with LOCAL set), shown in the first cycle in which the synchronized
input was high, with the top 16 fraction bits and the domain's step epoch. That
cycle starts one ``clk`` edge after the first edge that samples the pin high.
The constraints hold the delay from the pin to the first synchronizer flop to
at most 1 ns.

Events enter the ``FIFO_DEPTH`` deep event FIFO one per cycle, lowest input
first, and each push sets IRQ bit 6. An event that finds the FIFO full, or that
arrives while an earlier event of the same input still waits for the FIFO, is
dropped and counted in ``EVENT_DROPS``. You read an event by reading
``EVENT_INFO`` first, which pops it, and then the other event words. When
``EVENT_INFO`` shows VALID clear, the FIFO was empty and the other words still
hold the previous event.

Port RX registers
~~~~~~~~~~~~~~~~~

The RX registers are at 0x000 in the port window (0x2000 + 0x400 x *p*). Every
one of them is a counter.

====== ================ ====== ===== ==========================================
Offset Name             Access Reset Counts
====== ================ ====== ===== ==========================================
0x000  RX_FRAMES        RC     0     Frames received on PHY RX
0x004  RX_PTP           RC     0     PTP frames checked
0x008  RX_GOOD          RC     0     PTP frames that passed every check
0x00C  RX_ERR_FCS       RC     0     Rejected, check 1
0x010  RX_ERR_TRUNCATED RC     0     Rejected, check 2
0x014  RX_ERR_VERSION   RC     0     Rejected, check 3
0x018  RX_ERR_TYPE      RC     0     Rejected, check 4
0x01C  RX_ERR_LENGTH    RC     0     Rejected, check 5
0x020  RX_ERR_DOMAIN    RC     0     Rejected, check 6
0x024  RX_ERR_SDO       RC     0     Rejected, check 7
0x028  RX_ERR_RESERVED  RC     0     Rejected, check 8
0x02C  RX_DROP_PDELAY   RC     0     Descriptors lost to a full pdelay class
0x030  RX_DROP_SYNC     RC     0     Descriptors lost to a full sync class
0x034  RX_DROP_ANNOUNCE RC     0     Descriptors lost to a full announce class
0x038  RX_TRACE_DROP    RC     0     Announces that got no pathTrace slot
0x03C  RX_DROP_EPOCH    RC     0     Descriptors dropped because the port
                                     epoch changed while they were read
====== ================ ====== ===== ==========================================

RX_PTP always equals RX_GOOD plus the eight RX_ERR counters.

Ingress checks
~~~~~~~~~~~~~~

The parser reads every PHY RX beat once, in the cycle after it arrives, and
never holds the stream. A frame begins with a ``sof`` beat, and beats outside a
frame are ignored. A frame is a PTP frame when, after no, one or two VLAN tags
(TPID 0x8100 or 0x88A8, in any order), one of these holds:

- the EtherType is 0x88F7,
- the EtherType is 0x0800, the IPv4 version is 4, IHL is 5 or more, MF is clear,
  the fragment offset is 0, the protocol is 17, and the UDP destination port is
  319 or 320 (the UDP header starts 4 x IHL bytes into the IPv4 header),
- the EtherType is 0x86DD, the IPv6 version is 6, Next Header is 17, and the UDP
  destination port is 319 or 320.

The headers in front of the PTP message must also end before the last four
bytes of the frame. The PTP message starts after the EtherType or after the
8-byte UDP header, and the received length is the number of bytes from there up
to the FCS. The IPv4 header checksum and the UDP length and checksum are not
checked. Any other frame, including one with a third VLAN tag or an IPv6
extension header, counts in RX_FRAMES only.

Every PTP frame counts in RX_PTP and then in exactly one further counter. The
checks run in the order below, and the first one that fails names the counter.
A frame that fails none counts in RX_GOOD. Byte offsets are counted from the
first byte of the PTP message.

===== ================ =========================================================
Check Counter          The frame fails when
===== ================ =========================================================
1     RX_ERR_FCS       The FCS is wrong, ``err`` is set with ``eof``, or a new
                       ``sof`` arrives before ``eof``.
2     RX_ERR_TRUNCATED Fewer than 34 bytes were received.
3     RX_ERR_VERSION   versionPTP (low nibble of byte 1) is not 2.
4     RX_ERR_TYPE      messageType is not Sync, Follow_Up, Pdelay_Req,
                       Pdelay_Resp, Pdelay_Resp_Follow_Up, Announce or
                       Signaling. Over UDP, Delay_Req and Delay_Resp are
                       accepted as well.
5     RX_ERR_LENGTH    messageLength is larger than the received length, or
                       smaller than the length of its type (Sync and Delay_Req
                       44, Follow_Up 76, Pdelay messages and Delay_Resp 54,
                       Announce 64, Signaling 60).
6     RX_ERR_DOMAIN    No enabled domain has the message's domainNumber. A CMLDS
                       message fails when domainNumber is not 0.
7     RX_ERR_SDO       The first enabled domain with that domainNumber has
                       another majorSdoId or minorSdoId. A CMLDS message fails
                       when minorSdoId is not 0.
8     RX_ERR_RESERVED  A reserved field is not zero: bytes 16 to 19 of every
                       message (messageTypeSpecific), bytes 34 to 53 of
                       Pdelay_Req, or bytes 34 to 43 and 46 of Announce.
===== ================ =========================================================

A CMLDS message is a Pdelay_Req, Pdelay_Resp or Pdelay_Resp_Follow_Up with
majorSdoId 2. It does not depend on the domain table, so it is accepted in
every domain configuration. A Pdelay message with another majorSdoId is checked
against the domain table like any other message.

A frame whose ``sof`` arrives while the port is in reset, or that sees port
reset in any cycle up to two cycles after its ``eof``, counts in RX_FRAMES only
and makes no descriptor. Every frame still reaches MAC RX unchanged.

Each layer-2 frame that passes every check makes one descriptor of its class:
pdelay for the three Pdelay messages, sync for Sync and Follow_Up, announce for
Announce and Signaling. UDP messages make no descriptor. Two cycles after the
``eof`` beat is on PHY RX the descriptor enters the port's descriptor store,
unless its class already holds ``ATW_CLASS_FIFO_DEPTH`` (4) descriptors. It is
then dropped, counted in its RX_DROP counter, and IRQ bit 9 is raised.

Descriptor formats
^^^^^^^^^^^^^^^^^^

Each class has a descriptor of its own that holds exactly the fields its engine
reads. The formats are ``ATW_DP_*`` (pdelay), ``ATW_DS_*`` (sync) and
``ATW_DA_*`` (announce) in ``rtl/atw_defs.vh``. A descriptor is stored as
64-bit words, word *k* holding bits 64 x *k* + 63 to 64 x *k*, and unused bits
read as zero. Only the announce class carries a message body.

Pdelay class, 7 words:

============ ========= =========================================================
Field        Bits      Contents
============ ========= =========================================================
TYPE         3:0       messageType
PORT_EPOCH   7:4       Port epoch when the descriptor was written
FLAGS        23:8      flagField
SEQ          39:24     sequenceId
CORR         103:40    correctionField
SRC_ID       183:104   sourcePortIdentity
TS_LOCAL     277:184   LocalClock ingress timestamp
TS           357:278   requestReceiptTimestamp (Pdelay_Resp) or
                       responseOriginTimestamp (Pdelay_Resp_Follow_Up), as
                       seconds[47:0] and nanoseconds[31:0]; zero for Pdelay_Req
REQ_ID       437:358   requestingPortIdentity; zero for Pdelay_Req
============ ========= =========================================================

Sync class, 10 words:

============ ========= =========================================================
Field        Bits      Contents
============ ========= =========================================================
TYPE         3:0       messageType
DOM          5:4       Index of the matched domain
PORT_EPOCH   9:6       Port epoch when the descriptor was written
DOM_EPOCH    13:10     Reset epoch of the domain as the frame starts
STEP_EPOCH   17:14     Step epoch of the domain in the ``sof`` cycle
FLAGS        33:18     flagField
SEQ          49:34     sequenceId
CORR         113:50    correctionField
SRC_ID       193:114   sourcePortIdentity
TS_LOCAL     287:194   LocalClock ingress timestamp, with ASYMMETRY subtracted
TS_DOM       381:288   Domain ingress timestamp, with ASYMMETRY subtracted
ORIGIN       461:382   originTimestamp (Sync) or preciseOriginTimestamp
                       (Follow_Up)
CSRO         493:462   cumulativeScaledRateOffset of the Follow_Up information
                       TLV
GM_TBI       509:494   gmTimeBaseIndicator
GM_PHASE     605:510   lastGmPhaseChange
GM_FREQ      637:606   scaledLastGmFreqChange
============ ========= =========================================================

ORIGIN to GM_FREQ are laid out as ``ATW_B_ORIGIN`` to ``ATW_B_GM_FREQ`` of the
message body. A two-step Sync (44 bytes) has CSRO to GM_FREQ zero.

Announce class, 5 words:

============ ========= =========================================================
Field        Bits      Contents
============ ========= =========================================================
TYPE         3:0       messageType (Announce or Signaling)
DOM          5:4       Index of the matched domain
PORT_EPOCH   9:6       Port epoch when the descriptor was written
DOM_EPOCH    13:10     Reset epoch of the domain as the frame starts
FLAGS        21:14     flagField octet 1 (leap61 to frequencyTraceable)
SRC_ID       101:22    sourcePortIdentity
BODY         269:102   Bits 167 to 0 of the message body, ``ATW_B_UTC_OFFSET``
                       to ``ATW_B_TR_VALID`` for Announce and
                       ``ATW_B_TARGET_ID`` to ``ATW_B_SIG_FLAGS`` for Signaling
============ ========= =========================================================

DOM is 0 for a CMLDS message, which has no domain fields in its descriptor.
TS_LOCAL and TS_DOM follow the timestamp rule for the frame's own ``sof`` beat,
also when that beat cuts the frame before it. Body fields that lie beyond
messageLength read as zero. For Signaling, SIG_SUBTYPE is the last byte of
organizationSubType. With the gPTP-capable TLV (subtype 4) SIG_INT0 holds
logGptpCapableMessageInterval and SIG_FLAGS its flags. With any other subtype
SIG_INT0, SIG_INT1 and SIG_INT2 hold bytes 54 to 56 (the linkDelay, timeSync
and announce intervals of the message interval request TLV) and SIG_FLAGS
byte 57. The announce body also carries the pathTrace slot of the Announce
(TR_SLOT, TR_LEN, TR_OVERFLOW, TR_OWN_ID, TR_PORT and TR_VALID), described
below.

Descriptor store
^^^^^^^^^^^^^^^^

Every port keeps its descriptors in one 256 x 64 two-port RAM (``atw_ram_2p``
with ``FORCE_MACRO`` set, so two 256 x 32 SRAM macros at every size). The RAM
holds ``ATW_DESC_SLOTS`` (16) slots of 16 words, and slot *s* holds word *k* of
its descriptor at address 16 x *s* + *k*. A free map of the 16 slots and one
queue of 4 slot indices per class are kept in flops.

The parser takes the lowest free slot for every frame when its ``sof`` beat
arrives, and it writes each word of the descriptor into that slot as soon as
the fields the word holds are final. No copy of the descriptor is kept. A word
is final when the parser has taken the last PTP beat that feeds it (sequenceId
for the header words, the last body beat for the others), or when that beat
lies beyond messageLength, and a word with a timestamp also waits for the TSU
result. The words holding the pathTrace fields of an Announce wait for the end
of the message. The parser writes the lowest final word not yet written, one
word a cycle.

At the verdict, in the cycle after the frame's last beat, a frame that failed a
check, was sent over UDP or finds its class full returns its slot to the free
list, whatever was written into it. A frame that found no free slot from its
``sof`` to its verdict is dropped and counted like one that finds its class
full. A kept descriptor joins the tail of its class queue with its last word.
That is at the verdict for an Announce or Signaling descriptor and at most four
cycles later for a sync or pdelay one, whose last body words can end two beats
before the FCS. The parser clears its message fields at the first PTP header
beat of the next frame and not at its ``sof``, so those last words keep their
fields. Two descriptors of one port are at least 31 cycles apart (the shortest
accepted frame, a 44-byte Sync, at one beat per cycle), so only one slot is
written at a time and the class room seen at the verdict still holds when the
slot is queued. The store never holds the parser, and every port keeps line
rate whatever the engines do. At most 12 slots are queued, one is written and
two are under read (in the cycle in which one read ends and the next begins),
so a frame always finds a free slot.

A descriptor can wait in the store while its domain's step epoch or reset
epoch advances sixteen times and comes back to the value the descriptor
carries. The store therefore records every advance for each slot. While a slot
is written, the store keeps two flags per domain, which a step and a domain
reset of that domain set. With word 0, the slot takes the flags of its
message's domain and from then on follows that domain alone, up to the grant.
If a flag is set, word 0 leaves the port with the domain's epoch of the grant
cycle, its top bit inverted, in place of the one it carries:

- a step replaces STEP_EPOCH of a Sync class descriptor,
- a domain reset replaces DOM_EPOCH of a Sync or Announce class descriptor.

The engine then treats the descriptor as it would after a single advance. A
domain reset drops it, and after a step a Sync is still accepted but gives no
sample. The TSU takes the step epoch in the ``sof`` cycle and the parser takes
the reset epochs one cycle later, when the slot opens. A step in the cycle of
the open therefore counts and a domain reset in it does not. Pdelay class
descriptors carry no domain epochs and are never changed.

An engine reads the head descriptor of a class over consecutive cycles:

====================== ====== ====== ==========================================
Signal                 Dir    Width  Description
====================== ====== ====== ==========================================
``desc_valid``         out    3      Class queue not empty, per class
``desc_req``           in     3      The class's engine asks for the head
                                     descriptor, per class
``desc_grant``         out    3      The head leaves the queue and its read
                                     starts, per class
``desc_word_valid``    out    3      A word of the class's descriptor
``desc_word_data``     out    64     The word
``desc_word_last``     out    1      Last word of the descriptor
``desc_word_drop``     out    1      With the last word: discard the descriptor
====================== ====== ====== ==========================================

The rules are:

- An engine raises ``desc_req`` from a register and holds it until
  ``desc_grant``. It withdraws the request when ``desc_valid`` falls first,
  which only a port reset can cause.
- The grant comes from a register. In every cycle the store chooses, round
  robin, one class that requests now, for the next cycle if no read is in
  progress in it. The grant is raised in that cycle unless the class has
  emptied or the port is in reset, so a grant comes one cycle after the
  request at the earliest. It goes to one class at a time.
- Words 0 to *N* - 1 follow in the *N* cycles after the grant, one per cycle,
  with *N* = 7 (pdelay), 10 (sync) or 5 (announce). The next grant can come in
  the cycle of the last word for a request that waits, so reads run back to
  back.
- The slot returns to the free list after its last word is read, so a write
  never lands in a slot under read.
- When the port epoch changes or port reset is asserted between the grant and
  the last word, ``desc_word_drop`` is set with the last word. The engine
  discards the descriptor and the store counts it in RX_DROP_EPOCH.
- A port reset empties the queues and abandons a write in progress. Every slot
  goes back to the free list, except one under read, which returns after its
  last word.

An engine's request waits at most for the read in progress and one read of the
third class, which is *W* cycles: 15 for the peer delay engine, 12 for the sync
engine and 17 for the BMCA. A request that finds the read port idle waits one
cycle.

When a layer-2 Announce's messageType arrives outside port reset, the parser
asks the port's pathTrace store for a slot and takes ``alloc_grant`` in the
cycle after the request. Without a grant the trace is dropped, the
Announce counts in RX_TRACE_DROP whatever the later checks find, and its
descriptor has TR_VALID clear. The pathTrace TLV is recognised by tlvType
0x0008 at byte 64. Its entries are the 8-byte words from byte 68 on that lie
inside both its lengthField and messageLength. The first 64 entries are
written to the slot and their number is TR_LEN. A further entry sets
TR_OVERFLOW. TR_OWN_ID is set when any entry, stored or not, equals
``CLOCK_ID``. At the end of the frame the parser reports the slot with keep set
if the descriptor was queued and clear otherwise. A port reset during the frame,
the cycle of the grant or of the frame's end included, frees the slot in the
store, and the parser then reports nothing for it and writes no further entry.

``m_mac_rx_ts`` carries the LocalClock ingress timestamp of every frame, PTP or
not, without ASYMMETRY.

Port TSU registers
~~~~~~~~~~~~~~~~~~

The TSU registers are at 0x100 in the port window. Latencies and ASYMMETRY are
in units of 2^-16 ns, so a latency can be up to about 65.5 us and the asymmetry
up to about 32.7 us either way.

====== ============ ====== ===== ============================================
Offset Name         Access Reset Fields
====== ============ ====== ===== ============================================
0x100  RX_LAT_1G    RW     0     Ingress latency at 1 Gb/s, unsigned
0x104  RX_LAT_100M  RW     0     Ingress latency at 100 Mb/s, unsigned
0x108  TX_LAT_1G    RW     0     Egress latency at 1 Gb/s, unsigned
0x10C  TX_LAT_100M  RW     0     Egress latency at 100 Mb/s, unsigned
0x110  ASYMMETRY    RW     0     delayAsymmetry, signed
0x120  SW_TS_TAG    RO     0     Reading pops the software store. [31] VALID,
                                 [15:0] tag
0x124  SW_TS_FRAC   RO     0     [15:0] fraction of the popped timestamp
0x128  SW_TS_NS     RO     0     [29:0] nanoseconds
0x12C  SW_TS_SEC_LO RO     0     Seconds [31:0]
0x130  SW_TS_SEC_HI RO     0     [15:0] seconds [47:32]
0x134  SW_TS_LEVEL  RO     0     Entries in the software store
0x140  PHASE_LATE   RC     0     Counter of PHY TX frames whose phase came late
0x144  REC_DROP     RC     0     Counter of two-step records dropped
0x148  SW_DROP      RC     0     Counter of software timestamps dropped
====== ============ ====== ===== ============================================

Timestamp capture
~~~~~~~~~~~~~~~~~

The clock's fraction below 2^-16 ns is dropped before latency, phase and
asymmetry are applied, so every timestamp is the exact value of the rule in
"Timestamps" rounded down to 2^-16 ns. Borrow and carry across a second are
exact, and seconds wrap modulo 2^48.

Each TSU forms every timestamp in one shared adder of two pipeline stages,
which takes one sum a cycle. A port receives and transmits at once, so an
ingress and an egress frame can start in the same cycle and their sums can
meet. The adder serves the waiting sums in the order of the table, so the
egress sums never wait, because one-step editing waits for them.

================================ ============== ======== ==========================
Sum                              Asked in cycle Longest  Result
                                                wait
================================ ============== ======== ==========================
Egress, domain of DOM            *T* + 4        0        to the editor in *T* + 6
Egress, LocalClock               *T* + 5        0        in *T* + 7, with the record
                                                         and software timestamp
Ingress, LocalClock for MAC RX   *S* + 1        2        by *S* + 5, when MAC RX
                                                         takes it
Ingress message, LocalClock      *M* + 1        2        both with ``ts_valid`` in
Ingress message, message domain  *M* + 2        2        *M* + 4 to *M* + 6
================================ ============== ======== ==========================

*T* is the cycle in which the egress ``sof`` beat is accepted, *S* the cycle of
the ingress ``sof`` and *M* the cycle of ``meta_valid``, which comes after
domainNumber, at least 10 cycles after *S*. The egress sums of one frame take
two consecutive cycles and the next egress frame starts at least 8 cycles
later, so an ingress sum waits at most two cycles. For the MAC RX sums this
holds as long as PHY RX does not start a frame in four consecutive cycles, and
every ingress ``sof`` gets a sum of its own, also one that cuts a frame in the
cycle after the frame's ``sof``. The two ingress sums of a message cannot meet
the MAC RX sum of the same frame. A ``sof`` that cuts the frame in or after the
cycle of ``meta_valid``, before ``ts_valid``, puts its MAC RX sum ahead of the
message sums, so each such ``sof`` delays ``ts_valid`` of the cut frame by up
to one more cycle. The port receive path drops a ``ts_valid`` that comes
after the next ``sof``, because the cut frame builds no descriptor, and never
uses it for the frame that cuts it.

On egress the TSU uses the first ``m_phy_tx_phase_valid`` strobe in the cycle in
which the ``sof`` beat is accepted or in the three cycles after it. The egress
timestamp in the domain of DOM goes to the editor six cycles after the
accepted ``sof``, and ``tx_ts_local`` follows one cycle later. If no strobe
comes in time the timestamp is formed with phase 0 for the editor, the two-step
record and the software timestamp of the frame are dropped, PHASE_LATE counts
the frame and IRQ bit 8 is raised. A strobe outside that window is ignored.

A two-step record carries only the fields that the engines read. The engine
front end adds the port number, and no engine reads the domain's step epoch at
egress, so neither is stored.

=========== ======= ===========================================================
Field       Bits    Contents
=========== ======= ===========================================================
HANDLE      11:0    Request handle {slot, domain, messageType, engine}
SEQ         27:12   sequenceId of the request
TS_LOCAL    121:28  LocalClock egress timestamp
TS_DOM      215:122 Egress timestamp in the request's domain
PORT_EPOCH  219:216 Port reset epoch in the write cycle
DOM_EPOCH   223:220 Domain reset epoch of the request
=========== ======= ===========================================================

The record of a frame is written into the port's ``FIFO_DEPTH`` deep record
store seven cycles after its ``sof`` beat is accepted, and it is committed in the
cycle in which the frame's ``eof`` beat is accepted on PHY TX without ``err``,
as an ingress timestamp is committed only on a good FCS. Until then no engine
sees it. A frame that ends with ``err``, or that a port reset cuts short,
commits no record and counts nothing. A locally built frame is at least 32
beats long, so its ``eof`` always comes after the write.

A committed record is offered only to the engine that the handle names. A
record that finds the store full at the write, or whose handle names no
engine, is dropped. The drop is counted in REC_DROP and raises IRQ bit 8 when
the frame ends without ``err``. A record committed into an empty store is
offered from the second cycle after the commit, and after that the engine can
take one record a cycle.

The record therefore reaches its engine one frame length after the departure,
about 40 cycles for a 64-byte frame at 1 Gb/s and about 410 cycles at
100 Mb/s. An engine whose record never comes keeps waiting only until its next
message replaces the wait. The sync relay waits until the domain's next Sync is
posted on the port, and the peer delay responder until the next Pdelay_Req
that it answers. The peer delay initiator abandons the exchange after
``PD_TIMEOUT`` cycles. None of these is shorter than a frame at 100 Mb/s.

A MAC TX frame sent with ``s_mac_tx_sw_req`` pushes its tag and its LocalClock
egress timestamp into the ``FIFO_DEPTH`` deep software store and raises IRQ
bit 5. A full store drops the new entry, counts it in SW_DROP and raises IRQ
bit 8. You read an entry by reading SW_TS_TAG first, which pops the entry and
latches its timestamp into SW_TS_FRAC to SW_TS_SEC_HI. SW_TS_TAG shows VALID
whenever SW_TS_LEVEL was not zero in the cycle of the read, the cycle right
after a push included. When SW_TS_TAG shows VALID clear, the store was empty
and the other words still hold the previous entry.

Each store is a single-port SRAM (``atw_ram_1p`` with an SRAM macro at every
``FIFO_DEPTH``) with its pointers and level in flip-flops. The RAM's output
register holds the head entry, so a pop fetches the next entry in the same
cycle. A write has the RAM port first and delays a fetch by one cycle, which
never costs throughput because writes are at least eight cycles apart. A
record waits in its slot after the last committed entry until its frame ends,
and the next write of the port overwrites a slot that was never committed. The
record store is four 64 x 64 macros per port and the software store two.

A port reset empties both stores and cancels an egress capture in progress.

Port TX registers
~~~~~~~~~~~~~~~~~

The TX registers are at 0x200 in the port window. SENT(*i*) counts the frames
built from TX request line *i* (0 Pdelay_Resp, 1 Sync, 2 Follow_Up,
3 Pdelay_Resp_Follow_Up, 4 Pdelay_Req, 5 Announce, 6 Signaling).

=========== =============== ====== ===== =====================================
Offset      Name            Access Reset Fields
=========== =============== ====== ===== =====================================
0x200       TX_SRC_MAC_LO   RW     0     Source MAC address [31:0] (bytes 2
                                         to 5 on the wire)
0x204       TX_SRC_MAC_HI   RW     0     [15:0] source MAC address [47:32]
                                         (bytes 0 and 1 on the wire)
0x208       MAC_FAIR        RW     4     [7:0] local frames in a row after
                                         which a waiting MAC frame goes next
0x20C       PD_RESP_SPACING RW     0     Least spacing of Pdelay_Resp requests
                                         in cycles, 0 for no limit
0x220 + 4i  SENT(i)         RC     0     Counter of frames built from line *i*
0x240       RESP_DROP       RC     0     Counter of Pdelay_Resp requests
                                         dropped by the spacing
0x244       STALE_DROP      RC     0     Counter of requests dropped for a
                                         stale port epoch
0x248       HEADLESS_DROP   RC     0     Counter of MAC TX beats dropped
                                         because no ``sof`` came before them
0x24C       MAC_FRAMES      RC     0     Counter of MAC TX frames forwarded
0x250       TRACE_UNDERRUN  RC     0     Counter of Announces ended with
                                         ``err`` because a pathTrace entry
                                         came late
=========== =============== ====== ===== =====================================

Egress requests and frames
~~~~~~~~~~~~~~~~~~~~~~~~~~

An engine posts a message to a port in two parts. The TX request is held by
the engine on its line until the port takes it, or until a port reset or, for a
Pdelay_Req, a clear of ``PD_CFG.ENABLE`` withdraws it. It carries what the builder
and the editor need in the header and for the edit. The correctionField and the
body are written, when the request is posted, into a slot of the port's TX body
memory, and nothing changes them until the builder has sent the frame. A frame
therefore carries the origin, correction and grandmaster data of the moment its
request was posted, even when the engine's own state has moved on (the next
Sync pair of the domain, a BMCA update or a domain reset).

=================== ====== ====================================================
Request field       Bits   Meaning
=================== ====== ====================================================
``HANDLE``          12     Engine, messageType, domain and slot (two-step
                           records are routed by it)
``TYPE``            4      messageType
``DOM``             2      Domain index
``DOMAIN_NUM``      8      domainNumber
``MAJOR_SDO``       4      majorSdoId
``MINOR_SDO``       8      minorSdoId
``SEQ``             16     sequenceId
``FLAGS``           16     flagField
``LOG_INT``         8      logMessageInterval
``PORT_EPOCH``      4      Port epoch when the request was posted
``STEP_EPOCH``      4      Step epoch of the domain
``DOM_EPOCH``       4      Domain epoch
``ONE_STEP``        1      See the edit fields below
``ORIGIN_NOW``      1      See the edit fields below
``HAS_BODY``        1      A body was written for the request. When clear,
                           correctionField and the body are sent as zeros
``TR_*``            17     Announce only: pathTrace slot, port, length, valid
                           and overflow, as in the body of the same name
``REF``, ``RATE``   126    See the edit fields below
=================== ====== ====================================================

A port's TX body memory holds 8 slots of 8 words of 64 bits (one
``atw_ram_2p`` mapped to two 64 x 32 SRAM macros). A slot holds the message
from correctionField on, in 16-bit message words in wire order and four to a
word (the first in bits 63:48): correctionField in word 0, then the message
from byte 34 on. Every line holds at most one request, so at most 7 slots are
in use (6 lines with a body and the frame in the builder) and a post always
finds a free slot. A slot is taken by the first word written for a line,
passes to the builder when the request is taken, and is free again after the
``eof`` beat of the frame has gone, when a request is dropped, or on a port
reset.

Each of the three engines writes bodies through one body writer that it
shares among its ports. The writer copies the body when the request is posted
and then writes one word a cycle to the port. Its words per body are:
Follow_Up and one-step Sync 7, Announce 6, Signaling 5, Pdelay_Resp and
Pdelay_Resp_Follow_Up 4. Pdelay_Req and a two-step Sync have no body. While its writer
is busy the sync engine posts nothing and the BMCA posts no Announce or
Signaling, and each waits as it waits for a busy line. The pdelay engine's
writer takes the responses in port order after they are posted, from the
fields that the engine holds for them unchanged until they are taken.

The port offers each cycle of its body memory to one engine from a register.
It chooses the engine for the next cycle from the words waiting now, so a
body's first word is written one cycle after it is offered and the next words
of the same body one per cycle. When words for one port meet in a cycle, the
pdelay engine wins over the sync engine and both win over the BMCA. The loser
sees its ready low, keeps the word and offers it again in the next cycle. Each line of a port holds at most
one body, so between two requests that the builder takes, the winners can
write at most 22 words to the port ahead of a loser (Pdelay_Resp and
Pdelay_Resp_Follow_Up 4 words each, Sync and Follow_Up 7 each). A word for a
port in reset is taken and dropped, and the writer drops the rest of that
body. The word write is a valid and ready handshake from the engines to
the port, with the ready from a register.

The builder takes one TX request at a time, in a cycle in which it is idle and
the port is not in reset, and raises ``txq_ready`` of the winning line for that
cycle. The port chooses the winning line and the requests to drop one cycle
ahead, from the requests posted in the cycle before that are not popped in it,
so ``txq_ready`` comes from registers and a request is taken or dropped one
cycle after it is first seen at the earliest. A request with ``HAS_BODY`` set can be taken or dropped from the cycle
after its last body word is written. The lines win in the order Pdelay_Resp,
Sync, then Follow_Up and Pdelay_Resp_Follow_Up (these two alternate when both
wait), Pdelay_Req, Announce, Signaling. Two requests are taken and dropped at
once, whatever the builder is doing:

- a request whose PORT_EPOCH is not the port epoch (STALE_DROP),
- with PD_RESP_SPACING set to *N*, a Pdelay_Resp request that comes less than
  *N* cycles after the last Pdelay_Resp request that was built (RESP_DROP).

On an idle port (no frame in the builder or the editor, and no MAC TX frame in
progress or waiting) a request without a body is taken in the cycle after the
one in which ``txq_valid`` rises. A request posted with a body in cycle *T*
rises ``txq_valid`` in *T* + 1 and, when no other word for the port wins, is
taken in *T* + 3 + *n* for a body of *n* words, or one cycle later for a pdelay
response. The ``sof`` beat enters the editor in the first cycle with
``m_phy_tx_ready`` high from 3 cycles after the request is taken, and it is
accepted on PHY TX in the depth-th cycle with ``m_phy_tx_ready`` high after
that. With ready held high this is 3 + depth cycles (21 up to 4 ports). The
body write adds its *n* + 2 cycles ahead of that, which a one-step edit counts
as residence like any other wait. An Announce with a pathTrace TLV starts later,
once its first entries are buffered as described below. A request that finds
the port busy also waits for the frame in progress and for the lines that win
over it. The two-step record of a frame is committed to the record store when
its ``eof`` beat is accepted on PHY TX without ``err``.

The builder reads its slot one word ahead of the frame, from the cycle after it
takes the request, so the body leaves at one beat per cycle without a gap.

A taken request leaves as one frame at one beat per cycle. The messageType
follows the line, the header fields come from the request (majorSdoId,
domainNumber, minorSdoId, flagField, sequenceId,
logMessageInterval), messageTypeSpecific is 0, and controlField is 0 for
Sync, 2 for Follow_Up and 5 for the others. The twoStepFlag is set in a Sync
whose request has ONE_STEP clear, and cleared in a Sync or Pdelay_Resp whose
request has ONE_STEP set. The correctionField and body come from the slot, as
below, frames below 60 bytes are padded with zeros, and the editor appends the
FCS.

===================== =========================================================
Message               Body after the 34-byte header
===================== =========================================================
Sync                  10 zero bytes
Sync, ONE_STEP        ORIGIN (10 zero bytes when ORIGIN_NOW is set), then the
                      Follow_Up information TLV as in Follow_Up, so the
                      messageLength is 76
Pdelay_Req            20 zero bytes
Pdelay_Resp, _FU      PD_TS, then PD_REQ_ID
Follow_Up             ORIGIN, then the Follow_Up information TLV (tlvType 3,
                      lengthField 28, 00-80-C2, subtype 1) with CSRO, GM_TBI,
                      GM_PHASE and GM_FREQ
Announce              10 zero bytes, UTC_OFFSET, a zero byte, PRIO1, QUALITY,
                      PRIO2, GM_ID, STEPS, TIME_SOURCE, then the pathTrace TLV
Signaling             TARGET_ID, then one organization extension TLV (tlvType
                      3, lengthField 12, 00-80-C2, subtype SIG_SUBTYPE). With
                      subtype 4 the data is SIG_INT0, SIG_FLAGS and 4 zero
                      bytes, otherwise SIG_INT0, SIG_INT1, SIG_INT2, SIG_FLAGS
                      and 2 zero bytes.
===================== =========================================================

An Announce carries a pathTrace TLV when the request's TR_VALID is set,
TR_OVERFLOW is clear and TR_LEN is at most 64. The TLV holds the TR_LEN entries of slot TR_SLOT of
port TR_PORT followed by ``CLOCK_ID``, so TR_LEN 0 gives a TLV with this
instance alone. Any other Announce has no TLV and a messageLength of 64.

Four request fields are used only by the editor, for a Sync or Pdelay_Resp
sent one-step.

=============== ==================================================================
Field           Meaning
=============== ==================================================================
ONE_STEP        Send the message one-step. It is ignored on the other lines.
ORIGIN_NOW      The editor writes originTimestamp from the domain clock of
                DOM at departure (grandmaster Sync).
REF             LocalClock timestamp from which the residence is counted.
                The sync engine sets it so that departure - REF is the
                residence plus the link delay, and the pdelay engine sets
                t2 with the fraction cleared.
RATE            Rate offset applied to the residence (0 for Pdelay_Resp).
=============== ==================================================================

When TR_LEN is above 0 the builder sets its hold on the slot in the cycle after
it takes the request, where it takes over from the hold of the posted request,
reads the entries in order with up to four in its buffer,
and starts the frame once two entries (or all of them, if fewer) are buffered.
It releases the hold in the cycle after the ``eof`` beat has gone. With TR_LEN 0
the store is neither held nor read. A read must be answered
within 11 cycles of its first ``tr_rd_valid`` cycle, or the frame is still sent
without a gap but ends with ``err`` and counts in TRACE_UNDERRUN.

Frame switch
~~~~~~~~~~~~

The builder and MAC TX are switched only between frames, and at least one idle
cycle separates two frames. At each switch the builder wins when it has a frame,
unless a MAC frame is waiting (a ``sof`` beat is offered) and ``MAC_FAIR`` or
more local frames were sent since the last MAC frame. ``MAC_FAIR`` = 0 lets a
waiting MAC frame go first every time.

MAC TX enters a two-beat buffer, so ``s_mac_tx_ready`` is driven from a
register and drops in the cycle after the buffer fills. A beat without ``sof``
that leaves the buffer outside a MAC frame is dropped and counted in
HEADLESS_DROP, even while a local frame is sent. The sideband is taken with the
``sof`` beat.

Port editor registers
~~~~~~~~~~~~~~~~~~~~~

The editor registers are at 0x300 in the port window. The editor also keeps its
own copy of ``TX_LAT_1G`` and ``TX_LAT_100M``, taken from the writes to the TSU
registers.

=========== =============== ====== ===== =====================================
Offset      Name            Access Reset Fields
=========== =============== ====== ===== =====================================
0x300       TC_CFG          RW     0     [0] end-to-end transparent clock,
                                         [1] peer-to-peer transparent clock;
                                         applies to frames whose PTP header
                                         enters the editor after the write
0x310       EDITED          RC     0     Counter of frames whose
                                         correctionField was updated (transit
                                         and one-step)
0x314       CSUM_UPDATED    RC     0     Counter of UDP checksums updated
0x318       EDIT_SKIPPED    RC     0     Counter of frames chosen for an edit
                                         but sent unchanged
=========== =============== ====== ===== =====================================

Egress editor
~~~~~~~~~~~~~

The editor is a delay line in front of PHY TX, 18 beats deep up to 4 ports and
``NUM_PORTS`` + 14 beats above (22 at 8 ports). It moves only in cycles in
which ``m_phy_tx_ready`` is high, so a beat that enters it is offered on PHY TX
after depth - 1 more such cycles, and a frame keeps the beat spacing it came
with. The editor takes a new frame only while fewer than two frames are in the
line, which holds back only frames shorter than the line. It never holds the
line back for an edit. After taking an ``eof`` beat it refuses the next beat for
one cycle in which it moves, so the idle cycle between two frames survives any
pattern of ``m_phy_tx_ready``.

``tx_sof`` is high in the cycle in which a ``sof`` beat is accepted on PHY TX,
and the other ``tx_*`` outputs hold the fields of that frame. ``tx_rec_req`` is
set for locally built Pdelay_Req and for two-step Sync and Pdelay_Resp. A
one-step Sync or Pdelay_Resp pushes no egress record, because its departure
time is already in the frame. ``tx_handle``, ``tx_seq``, ``tx_dom`` and
``tx_dom_epoch`` come from the request of a local frame, and ``tx_sw_req`` and
``tx_sw_tag`` from the sideband of a MAC frame.

In this section *D* is the LocalClock egress timestamp of the frame, *D*\ :sub:`d`
its egress timestamp in the domain of DOM, and ratio(*e*) x *R* stands for
*R* + floor(*R* x *e* / 2^41) in units of 2^-16 ns, so every scaled value is
rounded down.

=============================== ===================================================
Local frame                     Edit
=============================== ===================================================
Sync, ONE_STEP and ORIGIN_NOW   originTimestamp is the seconds and nanoseconds of
                                *D*\ :sub:`d`, and correctionField is CORR plus the
                                fraction of *D*\ :sub:`d`
Sync or Pdelay_Resp, ONE_STEP   correctionField is CORR + ratio(RATE) x (*D* - REF)
any other                       none
=============================== ===================================================

A seconds rollover of either clock between the request and the departure is
handled like any other value, because both fields are formed from the
departure time itself.

Rate product
^^^^^^^^^^^^

The residence *R* = *D* - *A* is counted from an anchor *A*, which is REF for a
local frame and ``s_mac_tx_ts`` for a transit frame. The editor keeps a running
value *R*\ :sub:`t` = LocalClock + TX_LAT - *A* for each frame in the line. It
starts when the ``sof`` beat enters the line, grows by 12.5 ns in every cycle
until the ``sof`` beat is accepted on PHY TX, and then gains phase x 0.78125 ns
in the cycle after the phase is known, so that it ends equal to *R* at most 4
cycles after the ``sof`` beat was accepted.
The editor asks the multiplier (client ``ATW_MUL_EDIT0`` + *p*) once per frame
for *e* x *R*\ :sub:`t` and, from the request on, keeps a running sum for each
frame in units of 2^11 x 2^-16 ns. One phase step of 0.78125 ns is 25 x 2^11
of these units and one cycle is 16 phase steps, so the sum gains 16 x 25\ *e*
one cycle after every later cycle in which *R*\ :sub:`t` grows, and
25\ *e* x phase once the phase is known. 25\ *e* is formed once, when the
rate is known. The product enters the same sum in the cycle it arrives,
without its low 11 bits, which never carry into the result because every other
term is a multiple of 2^11. A step or phase term that falls in that cycle is
added one cycle later. The sum is then exactly *e* x *R* with its low 11 bits
dropped, so the rounding above is the only one.

A local frame asks for the product when its ``sof`` beat enters the line. A
transit frame cannot ask before its domain is known, and the domain comes from
domainNumber, three beats after the UDP checksum. The request is therefore made
when the domainNumber beat enters the line, and the line depth is chosen for
that case. With *W* = ``ATW_MUL_EDIT0`` + ``NUM_PORTS`` - 1, the longest
multiplier wait, the product comes at most *W* + 5 cycles after the
domainNumber beat was taken, the new correctionField one cycle later and the
new checksum one cycle after that. The checksum beat reaches the edit stage no
earlier than depth - 4 cycles after the domainNumber beat, so the depth must be
at least *W* + 11. The depth above gives one cycle more. A local frame has its
product at most *W* + 6 cycles after entry, before its ``sof`` beat can leave,
and its new correctionField is ready at most 8 cycles after the ``sof`` beat is
accepted, two cycles before the first correctionField beat can reach the edit
stage.

An ORIGIN_NOW Sync takes *D*\ :sub:`d` from the TSU six cycles after its
``sof`` beat is accepted. The TSU's shared adder serves the egress sums ahead
of any ingress sum (see "Timestamp capture"), so this never moves when an
ingress frame starts in the same cycle or in the cycles around it. The
originTimestamp and the new correctionField (CORR plus the fraction) are then
ready 8 cycles after the ``sof`` beat is accepted. The first correctionField
beat, beat 11 of an untagged layer-2 Sync, reaches the edit stage 10 cycles
after it, so two cycles remain. The originTimestamp starts at beat 17, and the
UDP checksum of an IPv4 Sync at beat 20.

The running value assumes the nominal LocalClock increment of 12.5 ns
(``LOCAL_INC`` reset value). With another increment the rate term is wrong by
*e* times the difference per cycle of waiting. Change ``TX_LAT_1G``,
``TX_LAT_100M`` or the port speed only while no frame is in the line.

A frame is sent unchanged and counted in EDIT_SKIPPED when, as its ``sof``
beat enters the line, the LocalClock is neither in the second of *A* nor in the
next one, or when *R* is outside the signed 48-bit operand range (about
+/-2.1 s).

Transparent clock
~~~~~~~~~~~~~~~~~

A MAC TX frame sent with ``s_mac_tx_transit`` is edited when its PTP message
has versionPTP 2 and is one of these:

- a Sync over UDP with either bit of TC_CFG set,
- a Sync over layer 2 with the peer-to-peer bit set,
- a Delay_Req over UDP with the end-to-end bit set.

The header is found behind up to two VLAN tags (0x8100 or 0x88A8). UDP means
IPv4 with IHL 5, MF clear, fragment offset 0 and protocol 17, or IPv6 with Next
Header 17, and in both cases UDP destination port 319. The new correctionField
is, modulo 2^64,

  old correctionField + ratio(*e*) x (*D* - ``s_mac_tx_ts``), plus
  ``link_delay`` of ``s_mac_tx_in_port`` for a Sync when the peer-to-peer bit
  is set.

*e* is ``dom_rate_ratio`` of the domain whose ``DOM_CFG`` has ENABLE set and
matches both domainNumber and majorSdoId of the message (the lowest such
domain). A message of any other domain is given a ratio of 1.

The UDP checksum is updated from the old and new correctionField by the
incremental rule of RFC 1624, and a result of 0 is sent as 0xFFFF. A checksum
of 0 is left as 0.

Every edited frame and every locally built frame leaves with a newly computed
FCS. When an edited frame came in with a wrong FCS, the least significant bit
of its first FCS byte is inverted, so it still leaves with a wrong FCS. Other
MAC frames leave unchanged, FCS included.

A port reset empties the line. If a PHY TX frame has begun, the beat that is
offered next on PHY TX becomes the last one, with ``eof`` and ``err`` set and
its data kept, so the frame leaves as a prefix of the original. That beat waits
for ``m_phy_tx_ready``, and no new frame is taken until it has gone.

Arithmetic engine
-----------------

The engine holds one signed 48 x 32 multiplier and one divider, shared by the
protocol engines. Each client keeps ``valid`` high until ``ready`` is high in
the same cycle. The engine returns the request's tag unchanged with the
result, so a client can drop a result that belongs to a request it no longer
needs. Nothing is accepted during core reset.

============== ==================================================================
Operation      Behaviour
============== ==================================================================
Multiply       ``a`` (signed 48 bits) x ``b`` (signed 32 bits) gives the exact
               signed 80-bit product. One request is accepted per cycle, and
               the result comes exactly 4 cycles after the accepting cycle
               (``ATW_MUL_LATENCY``), on the ``mul_rsp_valid`` bit of the
               requesting client.
Divide         A signed 80-bit dividend and an unsigned 48-bit divisor give the
               quotient rounded toward minus infinity (signed 48 bits) and the
               remainder in [0, divisor). ``div_rsp_ovf`` is set when the
               divisor is zero or the quotient does not fit, and the quotient
               and remainder are then undefined. One divide runs at a time and
               its result comes 51 cycles after the accepting cycle.
============== ==================================================================

Requests of each class are granted round robin, and a multiply never waits
for a divide.

========== ========================================================
Class      Longest wait of a client from ``valid`` to acceptance
========== ========================================================
Multiply   ``NUM_MUL`` - 1 cycles (6 with the default 4 ports)
Divide     ``NUM_DIV`` x 51 cycles (102)
========== ========================================================

Test timescale
--------------

The top-level tests compress every message interval by 2^10 against the
IEEE Std 802.1AS-2020 defaults, so that a lock and a time-error measurement
take a few hundred Sync intervals (tens of milliseconds of simulated time).
The loop gains of the servo defaults are set for this Sync interval. Cycle
counts assume the nominal 12.5 ns clock.

==================== ============ ============ ========= =========================
Message              log interval Interval     Cycles    Registers
==================== ============ ============ ========= =========================
Sync, Follow_Up      -13          122.07 us    9766      ``SYNC_INTERVAL`` 9766,
                                                         ``SYNC_LOG_INTERVAL``
                                                         0xF3
Pdelay_Req           -10          976.56 us    78125     ``PD_INTERVAL`` 78125,
                                                         ``PD_LOG_INTERVAL`` 0xF6,
                                                         ``PD_TIMEOUT`` 39062
Announce             -10          976.56 us    78125     ``ANN_INTERVAL`` 78125,
                                                         ``ANN_LOG_INTERVAL`` 0xF6
==================== ============ ============ ========= =========================

The Sync receipt timeout is three Sync intervals (``SYNC_RECEIPT_TIMEOUT``
29298) and the Announce receipt timeout three Announce intervals
(``ANN_RECEIPT_TIMEOUT`` 234375). Every oscillator (each instance, the
grandmaster and the link partner) starts at a random offset within +/-90 ppm
and drifts linearly at up to +/-100 ppm/s of simulated time, which is a drift
of about 0.1 ppm/s scaled by the same 2^10. The frequency therefore stays
within +/-100 ppm over a chain run of up to 420 Sync intervals. Links have a
100 ns mean delay unless a test states otherwise.
