Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan against the
requirements added DR-14 to DR-18, and a review of the storage and area
revision after the first synthesis added DR-19 to DR-23, and a review of the release form
after the second synthesis added DR-24 to DR-28. The table keeps each failing case, its
severity, the fix, and the test or run that covers it. A test named here is
registered in ``dv/tests.list`` and runs with ``make test TEST=<name>``; a row
without a test says so.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A domain clock leaves reset near 0 s while the grandmaster is near
       1.7e9 s. A 64-bit interval wraps, the servo steps by the wrapped value
       and reports lock far from the grandmaster.
     - high
     - Offsets are full clock-format differences. Beyond the step threshold
       the servo steps by the full offset. The loop input is saturated.
     - ``servo_acquire``
   * - DR-2
     - The servo steps a domain while a two-step Sync captured before the step
       waits for its Follow_Up, so the same offset is corrected twice.
     - high
     - Every domain timestamp, descriptor and sample carries the step epoch.
       Stale samples are dropped and the median window is emptied on a step.
     - ``step_pending``, ``servo`` (unit)
   * - DR-3
     - A short port or domain reset ends while an arithmetic result or a
       descriptor of the old epoch is in flight, or a link drops in the
       middle of a PHY TX frame.
     - high
     - Reset epochs on every waiting item. A port reset ends an open PHY TX
       frame with ``eof`` and ``err``. Headless MAC TX beats after a reset are
       dropped.
     - ``resets``
   * - DR-4
     - Gate re-alignment divides into a 32-bit quotient, which overflows after
       37 hours with a 31.25 us cycle and at once on the PTP timescale.
     - medium-high
     - The divider takes an 80-bit dividend and gives a 48-bit quotient and the
       remainder. Re-alignment uses the remainder.
     - ``arith`` (divider range), ``gate``
   * - DR-5
     - Two responders answer one Pdelay_Req. Pairing on sequenceId alone
       combines t2 of one with t3 of the other.
     - medium-high
     - An exchange with two responses is abandoned. The follow-up is matched
       on sequenceId and the responder's sourcePortIdentity.
     - ``two_responders``, ``make model`` (pdelay_pairing)
   * - DR-6
     - After a grandmaster frequency step every sample falls outside the
       outlier gate, and the loop gets no input.
     - medium
     - A configured number of consecutive rejections raises PTSF-unusable,
       empties the window and returns the servo to acquire.
     - ``servo`` (unit)
   * - DR-7
     - Seven master ports relay one slave port's pathTrace at once, which
       needs more reads than one single-port macro gives while the parser also
       writes.
     - high at 5 to 8 ports
     - One Announce at a time streams a store. Parser writes go first through
       a two-entry buffer. The builder prefetches and latches slot and length.
     - ``trace`` (unit), ``trace_large``
   * - DR-8
     - A bad Announce right after a good one overwrites the trace that the
       good one's descriptor will commit.
     - high
     - Trace slots per port for every holder (7 + ``NUM_DOMAINS`` + 2 x
       ``NUM_PORTS``, 19 at 4 ports). The descriptor carries its slot, and a
       held slot is never reused.
     - ``announce_trace``, ``trace`` (unit)
   * - DR-9
     - A one-step responder sends only the turnaround, so the initiator has no
       absolute t3 and neighborRateRatio never forms.
     - high
     - A one-step Pdelay_Resp carries t2, with t3 - t2 in correctionField. The
       initiator rebuilds t3.
     - ``mixed_chain``, ``onestep_chain``, ``pdelay_one_step``
   * - DR-10
     - Two domains with equal sequenceIds on one two-step port, or the own
       Pdelay_Req and a Pdelay_Resp with equal sequenceIds, swap their egress
       records.
     - high
     - Every TX request carries a handle that travels into its egress record,
       which is routed by handle.
     - ``two_domains``, ``make model`` (egress_pipeline)
   * - DR-11
     - The TSU and the sync engine both subtract delayAsymmetry, or neither
       does.
     - medium
     - Only the TSU subtracts it, from Sync ingress timestamps.
     - ``asymmetry``
   * - DR-12
     - A transit UDP checksum is updated before the old correctionField has
       been seen, so the carries are wrong.
     - medium
     - The transit delay line holds the frame until the old field has been
       seen.
     - ``tc_transit``, ``tx_backpressure``
   * - DR-13
     - A liar adds its error to every domain it relays, so comparing Global
       Time with its secondary over the same path flags nothing.
     - high
     - The secondary comes over an independent path. The monitor threshold,
       persistence and the topology are stated.
     - ``liar``
   * - DR-14
     - A neighbour restarts at sequenceId 0 after 40 minutes of Syncs. Every
       new Sync is older than the stored sequenceId in 16-bit order and is
       discarded for up to 68 minutes.
     - high
     - The stored sequenceId is cleared on a sync receipt timeout and when the
       sourcePortIdentity changes. Discarded Syncs do not restart the timeout.
     - ``neighbour_restart``, ``make model`` (sync_pairing)
   * - DR-15
     - One Pdelay_Resp delayed by 1 us moves meanLinkDelay by 500 ns, which
       shifts every domain's offsets and every relayed correction.
     - high
     - An outlier gate on the pdelay measurements, before meanLinkDelay and
       neighborRateRatio are published. A median or minimum selector
       (``PD_SELECT``) sits ahead of the gate.
     - ``pdelay_outlier``, ``pdelay_select``
   * - DR-16
     - The upstreamTxTime formula of the plan subtracts delayAsymmetry a second
       time, so relayed corrections are too large by the asymmetry.
     - high
     - The formula no longer subtracts it. The TSU alone applies it.
     - ``asymmetry``
   * - DR-17
     - A flood of valid Pdelay_Req frames keeps a Pdelay_Resp waiting at every
       frame boundary, so Sync, Announce and MAC frames stop.
     - high
     - A minimum spacing of Pdelay responses per port, the excess dropped and
       counted, and a turn for a waiting MAC frame after a bounded number of
       local frames.
     - ``pdelay_flood``
   * - DR-18
     - The MAC pauses inside a frame at 100 Mb/s, and the short egress delay
       line leaves a gap inside the PHY TX frame.
     - medium
     - MAC TX must present a beat in every cycle from ``sof`` to ``eof``. A
       bound checker asserts it, and idle cycles are allowed only on the
       receive streams.
     - assertion in the ``atw_port_tx`` checker, active in every top-level
       test
   * - DR-19
     - A one-step relay Sync waits behind a maximum-length frame at 100 Mb/s
       while the next Sync and Follow_Up overwrite the domain's relay context.
       A builder that reads live engine state sends the old Sync with the new
       origin and correction. The same holds for an Announce built across a
       BMCA update or a domain reset.
     - high
     - The correctionField and body are copied when the request is posted
       and written into a per-port TX body memory slot, which no write
       reaches until the builder has sent the frame. The pathTrace slot
       that an Announce request names is held from the post until the
       builder releases it, and the pathTrace store has a slot for every
       such holder (7 + ``NUM_DOMAINS`` + 2 x ``NUM_PORTS``).
     - ``tx_body_hold``, the assertions of the ``atw_tx_store`` checker (no
       write to a held or foreign slot, every word read equals the word
       written for that request) and of the ``atw_trace`` checker (no slot
       named by a queued or in-build Announce is granted or written, no
       parser is refused outside port reset) in every top-level test
   * - DR-20
     - A pdelay descriptor cut to its timestamp and requestingPortIdentity
       loses correctionField, flags, sequenceId and sourcePortIdentity. With a
       one-step neighbour t3 - t2 becomes 0, meanLinkDelay is half a
       turnaround high, and Pdelay_Resp_Follow_Up matching fails.
     - high
     - Each descriptor class carries exactly the fields its engine reads,
       listed in ``atw_defs.vh`` and in the interface specification.
     - ``pdelay``, ``pdelay_one_step``, ``two_responders``
   * - DR-21
     - An engine front end reads a descriptor slot over several cycles while
       the next frame of the port ends, is given the same slot and overwrites
       it, so the old header is read with the new timestamps. A port reset
       with a stalled read of a reused slot does the same.
     - high
     - A slot returns to the free list only after its last word is read, and
       the parser writes only free slots. A descriptor whose port epoch
       changes between its first and last word is dropped and counted.
     - ``desc_fill``, ``desc_fill_large``
   * - DR-22
     - Registering every output of a layout block makes the same-cycle
       handshakes (front-end pop, multiplier grant, trace read) one cycle
       late, so the pdelay engine pops one Pdelay_Resp twice, or a UDP
       checksum beat leaves before its new correctionField exists.
     - high
     - Registered block boundaries belong to the layout work, with a skid
       buffer or credits on every crossing handshake and an editor line deep
       enough for the added multiplier latency.
     - met: the multiplier and divider handshakes of ``atw_arith`` fit the
       request and grant budgets of doc/layout.rst and are the only
       input-to-output paths that scripts/pnr_paths.py lists at the default
       size. The engine front end pops records through a two-entry landing
       buffer, the descriptor store, TX body memory, TX request lines and
       pathTrace store choose their grant a cycle ahead, and every unit takes
       the port reset and epochs through a register (doc/layout.rst, Paths
       through a unit). ``trace_large``, ``relay``, ``pdelay`` and the formal
       proofs of the front end, descriptor store and TX body memory cover them
   * - DR-23
     - With the four named stores at no cost, about 78,500 flip-flops remain,
       so a budget of 74,000 cannot be met, and at the default depth the
       records and software timestamps stay below the wrapper threshold.
     - medium
     - The budget is 650,000 cells and 90,000 flip-flops. Records and
       software timestamps are in SRAM macros at every depth
       (``FORCE_MACRO``).
     - ``make synth``, figures in the README
   * - DR-25
     - Statistics counters in memory with pending counts: a one-cycle core
       reset clears the pending counts but not the memory words, so a read in
       the first cycle after it returns the old count and later flushes add to
       it. From power-up the words are random.
     - high
     - Each counter in memory has a zero flag in flops, set by core reset and
       by a clear. While it is set, reads and the flush take zero in place of
       the memory word, and the next flush clears it.
     - ``regs``: every counter read in the first access after a core reset in
       mid-traffic and after clears, with increments in the cycle of the read,
       of the clear and of the flush, against the testbench's own count. The
       storm counter balance on these counters is not run.
   * - DR-24
     - Engine records in memory are trusted when their stored epoch matches.
       A one-cycle core reset returns every epoch to 0, so an old peer delay
       record reads as current, and after exactly 16 resets of one port the
       4-bit epoch matches a record filled on another cable.
     - high
     - Each record has a valid bit in flops, cleared by core reset and by the
       reset of its port or domain and set by a write-back only while the
       epochs read at the start of the job are current. A read of a record
       with a clear bit, the bypass included, returns the reset value.
     - ``records_reset``, ``resets``, ``sync``
   * - DR-25
     - Counters in memory keep their memory word over a core reset, so a read
       in the first cycle after reset returns the old count, and a clearing
       walk takes 40 to 80 cycles.
     - high
     - One zero flag per counter in flops, set by core reset and a clearing
       write. While it is set, reads and the flush use zero. The next flush
       clears it.
     - ``counter_flush``, ``regs``
   * - DR-26
     - A receipt deadline kept in the record memory cannot be compared every
       cycle, and a job holding a newer deadline in its working register lets
       the timer service read the old one and raise a false timeout.
     - medium
     - Every deadline or timer that the timer service compares stays in flops.
     - ``receipt_deadline``, ``sync``
   * - DR-27
     - The four named area measures leave about 784,000 cells against the
       budget of 650,000.
     - medium
     - One datapath visited in turn for the edge-time arithmetic of the timing
       I/O, the step and slew logic of the clocks, the editor rate unit and
       the BMCA comparison and qualification.
     - ``make synth``, figures in the README. The BMCA receipt, comparison
       and interval logic is one datapath visited in turn (``bmca``,
       ``bmca_line``). The editor rate unit stays in each port, because a
       multiply shared across ports answers too late for an untagged
       layer-2 Sync, and was made smaller instead (``edit``). The budget is
       still missed by 41,743 cells (see the known issues)
   * - DR-28
     - A TSU adder shared between receive and transmit assumed frames of one
       port 31 cycles apart, but both directions can start a frame in the
       same cycle, and the correctionField path has about 2 spare cycles.
     - medium
     - Egress corrections go first. The interface specification restates the
       one-step margin with the wait.
     - ``same_cycle_sof``, ``same_cycle_sof_small``,
       ``same_cycle_sof_large``, ``tsu``, ``edit``
