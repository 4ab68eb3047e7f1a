Atwater-PTP unit layout
=======================

Atwater-PTP is laid out unit by unit with the stock OpenROAD-flow-scripts flow
for IHP SG13G2. Every unit that ``atw_ptp`` instantiates is its own design, and
``atw_port`` is laid out for one port with its port index as an input pin. The
top is not assembled. All units share one flow configuration (syn/pnr.mk) and
one set of constraints (syn/unit.sdc), so the port budgets below are the only
contract between two units.

Running a layout
----------------

You lay out one unit with ``make pnr UNIT=<module>``, for example::

    make pnr UNIT=atw_mon BUILD=/path/to/build JOBS=2

``JOBS`` sets the cores of the flow. ``SIZE=small`` builds the unit at 2 ports,
1 domain and a FIFO depth of 8, and ``SIZE=large`` at 8, 4 and 64; the default
is 4, 4 and 16. A unit of more than about 60,000 cells at the default size is
laid out at ``SIZE=small``. The flow writes everything under
``$(BUILD)/pnr`` (logs, reports and results by platform, unit and size), and
the target ends with ``scripts/pnr_report.py``, which prints one table row per
unit and fails when a report is missing or a line of it cannot be read.

The row gives the routed signal nets and those without wires, the violations
left by the detailed router, the worst and total setup and hold slack at the
slow and fast corners after extraction, the standard cells, macros, cell area,
utilization and the wall time of the flow, summed over its steps. A unit passes
when every net is routed, no router violation is left and no slack is negative
at either corner. ``make pnr`` is not part of CI.

The flow settings differ from the platform defaults in these points:

======================== ======================================================
Setting                  Value
======================== ======================================================
Synthesis                As ``make synth``: slang front end, ``-noabc``, one ABC
                         run per unit of 2,000 cells or more, ABC area script
Corners                  ``slow`` (1.08 V, 125 C) and ``fast`` (1.32 V, -40 C)
Floorplan                40 % core utilization, placement density 0.60, core
                         20 um inside the die
Power grid               Platform grid and ring (syn/pnr_pdn.tcl). The macro
                         pins ``VDD!``, ``VDDARRAY!`` and ``VSS!`` on Metal4
                         join the grid through Metal5 stripes over each macro.
Hold                     Repaired with 0.35 ns of margin. For ``atw_regs``
                         the repair after clock tree synthesis runs from
                         syn/pnr_regs_hold.tcl without the resizer's limit
                         on inserted buffers, because most of its outputs
                         come straight from flops
Fill                     ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only, because
                         the decap cells break rule M1.b
Reset                    ``rst_n`` is not timed in the floorplan step, because
                         it is one unbuffered net until placement, and is timed
                         as a data input from placement on
                         (syn/pnr_post_floorplan.tcl)
======================== ======================================================

Port budgets
------------

Every unit port has a maximum input or output delay at 80 MHz (12.5 ns). The
budget of a connection is split between the driving unit, the wire and the
receiving unit, and the wire always keeps 10 % of the period. A unit meets its
constraints in isolation exactly when its share of every connection is met.

Most ports carry data, which is launched from a flop near the port and may pass
through logic on the receiving side. The two ports of a same-cycle handshake,
in which a server turns a request into its grant in the cycle of the request,
have their own split. The client drives the request from a flop or a small
decode of its state, and the server's path from request to grant has 5.0 ns.
The client's operands stay in the data class and must hold while the request
waits.

========= =============== ===== ================ ========== ==========
Class     Driver's share  Wire  Receiver's share Input      Output
                                                 delay      delay
========= =============== ===== ================ ========== ==========
Data      30 % (3.75 ns)  10 %  60 % (7.5 ns)    5.0 ns     8.75 ns
Request   15 % (1.875 ns) 10 %  75 % (9.375 ns)  3.125 ns   10.625 ns
Grant     65 % (8.125 ns) 10 %  25 % (3.125 ns)  9.375 ns   4.375 ns
========= =============== ===== ================ ========== ==========

The input delay is the period less the receiver's share, and the output delay
is the period less the driver's share. Every setup check also carries 0.3 ns of
clock uncertainty, 0.1 ns for jitter and 0.2 ns of margin.

For hold, every output has a minimum output delay of -0.6 ns and every input a
minimum input delay of 0.4 ns, so a unit output changes no earlier than 0.6 ns
after the clock edge at the unit's clock pin, and no unit relies on an input
holding for more than 0.4 ns after the edge at its own pin. The difference of
0.2 ns is the hold budget for clock skew between two units laid out apart.
Two units that each meet their constraints therefore meet 80 MHz together when
the clock arrives at their pins within 0.2 ns of each other and the wire
between them fits in its 1.25 ns share less that skew.

These ports are in the handshake classes:

============== ======================================= =========================
Unit           Request                                 Grant
============== ======================================= =========================
``atw_arith``  ``mul_req_valid``, ``div_req_valid``    ``mul_req_ready``,
               (inputs, server)                        ``div_req_ready``
                                                       (outputs, server)
``atw_port``   ``mul_req_valid`` (output, client)      ``mul_req_ready`` (input)
``atw_pdelay`` ``mul_req_valid``, ``div_req_valid``    ``mul_req_ready``,
               (outputs, client)                       ``div_req_ready`` (inputs)
``atw_sync``   ``mul_req_valid`` (output, client)      ``mul_req_ready`` (input)
``atw_servo``  ``mul_req_valid`` (output, client)      ``mul_req_ready`` (input)
``atw_io``     ``div_req_valid`` (output, client)      ``div_req_ready`` (input)
============== ======================================= =========================

``pps_in`` and ``event_in`` are asynchronous and enter through ``atw_cdc_sync``.
They have no input delay and no hold check, and the path from each pin to the
first synchronizer flop is bounded to 1.0 ns of data path delay, without clock
latency (``set_max_delay -ignore_clock_latency``), because the interface
specification states the lag of the 1PPS and event timestamps from the pin.
syn/constraint.sdc, which ``make synth`` times, carries the same bound and the
same setup uncertainty.

Paths through a unit
--------------------

A path from an input to an output of the same unit has the period less both
delays, which is negative for every class pair except request to grant. Such a
path can only close timing as a same-cycle handshake in the table above, or
after a skid buffer or credits remove it. ``scripts/pnr_paths.py`` lists these
paths with Yosys, following the logic from each input to the outputs and
stopping at flops and SRAM macros::

    scripts/pnr_paths.py atw_arith -G NUM_MUL=7 -G NUM_DIV=2

At the default size it finds these paths:

============== ================================================ ===================================
Unit           Inputs                                           Outputs reached
============== ================================================ ===================================
``atw_arith``  ``div_req_valid``                                ``div_req_ready``
``atw_arith``  ``mul_req_valid``                                ``mul_req_ready``
``atw_arith``  ``rst_n``                                        ``div_req_ready``, ``mul_req_ready``
============== ================================================ ===================================

The other ten units, ``atw_pdelay``, ``atw_sync``, ``atw_bmca``,
``atw_trace``, ``atw_port``, ``atw_mon``, ``atw_servo``, ``atw_clk``,
``atw_regs`` and ``atw_io``, have no such path. The paths of ``atw_arith`` are
in the handshake classes. The reset input reaches both grants through the
reset buffer tree and one gate, and a data input leaves 3.125 ns before a
grant output for it.

The other handshakes and resets that cross a unit boundary are cut as below.
Each cut adds one cycle, which the interface specification states where it
describes the crossing.

======================== ================================== =====================================
Unit                     Crossing                           Cut
======================== ================================== =====================================
``atw_pdelay``,          record pop (``rec_valid`` to       ``atw_eng_front`` offers the pop to
``atw_sync``             ``rec_ready``)                     one port from a register, one cycle
                                                            ahead, into a two-entry landing
                                                            buffer
``atw_sync``             offset sample (``dom_epoch``,      ``smp_valid`` is the sample
                         ``dom_step_epoch``, ``dom_rst`` to register. A sample that goes stale
                         ``smp_valid``)                     in the cycle it is taken is dropped
                                                            by the servo.
``atw_pdelay``,          port reset and port epochs         Taken through a register at the
``atw_sync``,                                               unit's input, the same in every unit
``atw_bmca``,                                               that uses them
``atw_trace``,
``atw_port``
``atw_sync``             domain reset and domain epochs     Taken through a register at the
                         (``dom_rst``, ``dom_epoch``)       unit's input. The offset sample
                                                            checks the inputs unregistered
``atw_sync``             role in force (``role``)           Decoded into a register at the
                                                            unit's input
``atw_trace``            slot allocation (``alloc_req`` to  The slot chosen in the request cycle
                         ``alloc_grant``, ``alloc_slot``)   is answered from a register in the
                                                            next, when the parser takes it
``atw_trace``            builder read (``rd_valid`` to      Each store offers itself to one
                         ``rd_ready``)                      builder one cycle ahead
``atw_port``             descriptor read (``desc_req`` to   The store chooses the class one
                         ``desc_grant``)                    cycle ahead
``atw_port``             body write (``body_valid`` to      The body memory is offered to one
                         ``body_ready``)                    engine one cycle ahead
``atw_port``             TX request (``txq_valid``,         The winning line and the lines to
                         ``txq_data`` to ``txq_ready``)     drop are chosen one cycle ahead
======================== ================================== =====================================

Results
-------

The rows below are the output of ``scripts/pnr_report.py`` at the end of
``make pnr`` on the present RTL and the constraints above (setup uncertainty,
the hold skew budget and the bound on the asynchronous inputs). Each run used
two or three cores on a machine shared with other layouts and test builds. Slack is in ns, and
the wall time is the sum of the flow's steps in h:mm. The rows were recorded
in commit c1d6b9d, and the ``atw_mon`` row again in commit cd86dc8. The RTL
these units read, their headers and the layout constraints are unchanged
from those commits to commit 5c4e93a, so the rows hold for it.

============= ======= ====== ======== ===== ======== ======== ======== ======== ====== ======= ====
Unit          Size    Nets   Unrouted DRC   Setup    Hold     Setup    Hold     Cells  Util.   Wall
                                            slow     slow     fast     fast
============= ======= ====== ======== ===== ======== ======== ======== ======== ====== ======= ====
``atw_mon``   default 18,103 0        0     0.333    0.598    0.825    0.165    17,596 51.9 %  0:58
``atw_arith`` default 26,166 0        0     0.312    0.767    1.787    0.123    25,331 46.3 %  1:01
``atw_regs``  default 8,619  0        0     0.472    0.526    2.182    0.239    8,229  65.5 %  0:35
============= ======= ====== ======== ===== ======== ======== ======== ======== ====== ======= ====

The total negative slack is zero in every column. In ``atw_mon`` the path
from ``pps_in`` to its first synchronizer flop takes 0.25 ns at the slow
corner against its bound of 1.0 ns. The hold repair of ``atw_regs`` after
clock tree synthesis (syn/pnr_regs_hold.tcl) inserted 1,721 hold buffers,
because most of its outputs (``unit_wdata``, ``unit_write``, ``cfg_*``,
``s_apb_prdata``) come straight from flops, and the minimum output delay of
-0.6 ns plus the margin asks for about 0.95 ns after the clock edge on each of
them at the fast corner. The resizer's own repair in clock tree synthesis
stops at its limit on inserted buffers (RSZ-0060), so the unit skips it.

Runs of ``atw_servo`` and ``atw_clk`` on earlier RTL were stopped in the
first iteration of the detailed router, about an hour into it, with some
38,000 and 54,000 violations open, to make room for test runs on the same
machine. A run of ``atw_trace`` (eight SRAM macros) ended its first iteration
with 45,438 violations, most of them Metal2 spacing and shorts, and was
stopped in the second with 36,366 open, about an hour into the detailed
router. A second run of ``atw_trace`` at 32 % utilization and placement density 0.42
(syn/pnr.mk) routed every net with no router violation, and met hold at both
corners (+0.343 ns slow, +0.128 ns fast) and setup at the fast corner
(+2.535 ns), but missed setup at the slow corner by 0.556 ns (total -3.206 ns,
32,227 cells, 8 macros, 34.5 % utilization, 2:42 of wall time). The failing
paths run from the ``rd_port`` input into the address of a store's SRAM macro,
so the builder port choice must be registered before the macro address. In
the same batch ``atw_pdelay`` and ``atw_port`` at ``SIZE=small`` stopped in
global routing (congestion, and a maze-routing heap underflow on a TX body
memory output net of ``atw_port``), and ``atw_servo``, ``atw_clk``,
``atw_io``, ``atw_bmca`` and ``atw_sync`` (small) were still in detailed
routing, with 13,800 to 50,800 violations open, when the runs had to end.

The other units have not been laid out on the present RTL. The first run of
``atw_servo``, on earlier RTL, missed setup by 1.63 ns after placement (the
saturation of ``mul_rsp_product`` within the input's share of the cycle, and
``mul_req_valid`` decoded from the engine state). ``atw_servo`` now drives
``mul_req_valid`` and the gain operand from flops, registers the multiplier
response, and forms the state change from the registered states.
