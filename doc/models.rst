Pairing models
==============

Pairing a timestamp with the right message is a main job of the block, so its
rules are model-checked in Murphi with Rumur. There are three models in
``dv/model``. ``make model`` generates each verifier, compiles it with
``gcc -O2 -mcx16`` and runs it with a limit of five minutes. The run is not
part of CI. Fields that carry no information in a state (an empty slot, a free
entry) are undefined, which keeps the state space small.

Models
------

================== ==========================================================
Model              What it contains
================== ==========================================================
sync_pairing       A slave port receiving Sync and Follow_Up from an upstream
                   master over a channel that loses, duplicates and reorders
                   (a Follow_Up can arrive after the next Sync). Sequence
                   numbers wrap, the master can restart at sequenceId 0 and
                   change its sourcePortIdentity, and the receipt timeout runs
                   in Sync intervals.
pdelay_pairing     A Pdelay initiator with one responder, or two, that answer
                   or stay silent, with lost responses, repeated frames,
                   interleaving of the two responders and response timeouts.
egress_pipeline    One port, cycle by cycle: Sync requests of two domains on
                   the shared Sync line, the own Pdelay_Req and a Pdelay_Resp,
                   all with the same sequenceId, the priority arbiter, the
                   builder, the TSU capture waiting for the returned phase,
                   the two-step FIFO with drop on full, routing of each record
                   to its owner by handle, owners that may stall, request
                   timeouts, and port and domain resets with their epochs.
================== ==========================================================

Every message or record that reaches a state has a rule. A message that a
state does not expect is either discarded by a rule that the specification
states or stops the run with an error.

============================== ==============================================
Property                       Where it is checked
============================== ==============================================
data: a Follow_Up completes    sync_pairing, assertion at pairing
only the Sync of its own
interval
recovery: a restarted          sync_pairing, invariant
neighbour is accepted within
the receipt timeout
data: t2 and t3 come from one  pdelay_pairing, assertion at completion
response
ownership: a record reaches    egress_pipeline, invariant and routing
only the engine named in its
handle
data: an accepted record is    egress_pipeline, assertion and invariant
the capture of that request's
frame
order: one capture in flight   egress_pipeline, assertion
at a time, records in FIFO
order
deadlock freedom               every model, Rumur's stuttering check
============================== ==============================================

Sizes
-----

====================== =======================================================
Model                  Size
====================== =======================================================
sync_pairing           sequenceId modulo 16, two source identities, at most 3
                       frames in transit, a Follow_Up at most one Sync late,
                       receipt timeout of 3 intervals
pdelay_pairing         sequenceId modulo 4, two responders, at most 4 frames
                       in transit
egress_pipeline        2 domains, 4 request owners, frames of 3 beats, phase
                       returned 1 or 2 cycles after ``sof``, FIFO depth 2,
                       epochs modulo 2
====================== =======================================================

The run times and state counts of the last run are printed by ``make model``.

What the models leave out
-------------------------

- Time is counted in Sync intervals (sync_pairing) or exchanges
  (pdelay_pairing), not in cycles, and transit delays are short against an
  interval.
- egress_pipeline has a frame of 3 beats and a phase that returns within
  2 cycles. A real frame has at least 32 beats and the phase returns within 3
  cycles. Both keep exactly one capture in flight, which is the property the
  shorter values preserve.
- egress_pipeline gives every request the same sequenceId, which is the worst
  case for matching, so it does not model sequence numbers.
- A domain reset is not allowed while an item of that domain still carries the
  epoch that the reset would reuse. In the design the epoch has 4 bits and an
  item lives for a few cycles, while 16 domain resets take at least 64 APB
  cycles.
- Records never cross ports, so one port is modelled.
- Progress (the pipeline drains) is not checked as a liveness property,
  because Rumur's liveness pass took longer than five minutes at this size.
  Deadlock freedom is checked.

Findings and rules
------------------

Writing and running the models fixed the following rules. Each is stated in
the interface specification and has a top-level test or is listed as a known
issue.

============================================== ================================
Finding                                        Rule
============================================== ================================
A neighbour restarted at sequenceId 0 has its  The stored sequenceId is cleared
Syncs discarded as stale until its count       on a sync receipt timeout and
passes the stored one.                         when the sourcePortIdentity
                                               changes. Discarded Syncs do not
                                               restart the timeout.
A neighbour that restarts between a Sync and   A pending Sync expires when its
its Follow_Up sends a new Sync 0 that is       Follow_Up has not come within
discarded as a duplicate, and its Follow_Up    one Sync interval
then completes the old Sync.                   (``SYNC_INTERVAL``).
A Pdelay_Resp_Follow_Up matched on sequenceId  It is matched on sequenceId and
alone takes t3 of the other responder.         the responder's
                                               sourcePortIdentity, and an
                                               exchange with two responses is
                                               abandoned.
A responder that answers a repeated            The responder ignores a
Pdelay_Req twice gives two turnarounds that    Pdelay_Req whose sequenceId and
the initiator cannot tell apart when frames    sourcePortIdentity equal those
are lost.                                      of the request it last answered.
A request that times out while its record is   An engine waits longer for a
still in the pipeline lets that record match   two-step record than a record
the next request with the same handle.         can stay in the pipeline, and
                                               pops every record routed to it
                                               without waiting.
============================================== ================================

The models assume that a restarted neighbour has no frame left in transit,
because its reset lasts far longer than a frame on a link, and that one link
never reorders the frames of one sender.
