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

You lay out every unit with ``make pnr``, for example::

    make pnr BUILD=/path/to/build JOBS=8 PNR_AT_ONCE=4

The target runs the flow of each unit, ``PNR_AT_ONCE`` units at a time (default
1) on ``JOBS`` / ``PNR_AT_ONCE`` cores each, with each flow's output in
``$(BUILD)/pnr/<unit>.log``. It then prints one table row per unit and fails
when the flow of a unit stops or a unit misses routing or timing. A unit of
more than 40,000 cells at the default size (4 ports, 4 domains, FIFO depth 16)
is laid out at the small size (2 ports, 1 domain, FIFO depth 8):

============== ======= ==================================================
Unit           Size    Cells after synthesis (commit 07f1bf0)
============== ======= ==================================================
``atw_regs``   default 5,474 with the top-level glue
``atw_mon``    default 13,463
``atw_arith``  default 22,485
``atw_trace``  default 21,665
``atw_clk``    default 36,401
``atw_servo``  small   26,993 (56,964 at the default size)
``atw_io``     small   38,856 (55,322)
``atw_bmca``   small   26,430 (53,473)
``atw_sync``   small   54,009 (66,052)
``atw_pdelay`` small   69,517 (79,197)
``atw_port``   small   69,415 (one port, about 73,000)
============== ======= ==================================================

``atw_sync``, ``atw_pdelay`` and ``atw_port`` stay above 40,000 cells at the
small size, the smallest that the design supports.

``make pnr UNIT=<module>`` lays out one unit at ``SIZE=default`` (the
default), ``small`` or ``large`` (8 ports, 4 domains, FIFO depth 64) on
``JOBS`` cores. The flow writes everything under ``$(BUILD)/pnr`` (logs,
reports and results by platform, unit and size), and ``scripts/pnr_report.py``
prints the rows. It fails when a report is missing or a line of it cannot be
read.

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
Floorplan                40 % core utilization and placement density 0.60
                         for ``atw_mon``, ``atw_arith`` and ``atw_regs``, 32 %
                         and 0.42 for the others, core 20 um inside the die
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
Request clock            After clock tree synthesis, the flop that drives each
                         client request (``mul_req_valid``, ``div_req_valid``
                         of ``atw_port``, ``atw_pdelay``, ``atw_sync``,
                         ``atw_servo`` and ``atw_io``) is clocked from the
                         first clock buffer after the ``clk`` pin
                         (syn/pnr_request_clock.tcl), because the request's
                         1.875 ns share cannot hold a full clock tree of 1.1
                         to 1.6 ns. Its input paths lose that much of the
                         cycle, and the hold repair pads its output paths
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
``atw_regs`` and ``atw_io``, have no such path. The domain reset rise is
formed in ``atw_regs`` from its own registers, because ``atw_clk`` formed it
from its ``dom_rst`` input in the same cycle. The paths of ``atw_arith`` are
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
``make pnr UNIT=<module>``, one run per unit on this machine's 8 cores shared
with the other runs and test builds. Slack is in ns, and the wall time is the
sum of the flow's steps in h:mm. ``atw_regs`` was run on commit a22c5eb and
the other rows on commit a05d441. The RTL that these units read is the same
in both commits and in the commit that records these rows.

============= ======= ====== ======== ===== ======== ======== ======== ======== ====== ======= ====
Unit          Size    Nets   Unrouted DRC   Setup    Hold     Setup    Hold     Cells  Util.   Wall
                                            slow     slow     fast     fast
============= ======= ====== ======== ===== ======== ======== ======== ======== ====== ======= ====
``atw_regs``  default 8,610  0        0     0.538    0.535    2.214    0.216    8,220  65.8 %  2:02
``atw_mon``   default 18,103 0        0     0.333    0.598    0.825    0.165    17,596 51.9 %  2:56
``atw_arith`` default 26,166 0        0     0.312    0.767    1.787    0.123    25,331 46.3 %  3:10
============= ======= ====== ======== ===== ======== ======== ======== ======== ====== ======= ====

The total negative slack is zero in every column. In ``atw_mon`` the path
from ``pps_in`` to its first synchronizer flop takes 0.25 ns at the slow
corner against its bound of 1.0 ns. The hold repair of ``atw_regs`` after
clock tree synthesis (syn/pnr_regs_hold.tcl) inserts about 1,700 hold buffers,
because most of its outputs (``unit_wdata``, ``unit_write``, ``cfg_*``,
``s_apb_prdata``) come straight from flops, and the minimum output delay of
-0.6 ns plus the margin asks for about 0.95 ns after the clock edge on each of
them at the fast corner. The resizer's own repair in clock tree synthesis
stops at its limit on inserted buffers (RSZ-0060), so the unit skips it.

The other eight units have not been laid out to the end on the present RTL,
so ``make pnr`` fails. ``atw_trace`` and ``atw_servo`` were run on commit
a05d441 and were still in detailed routing, with 16,485 and 16,197
violations after their second iteration, when the time for these runs
ended.
After global routing and its timing repair, whose slack the flow estimates
from the global routes, ``atw_trace`` met setup at the slow corner (worst
0.000 ns, total 0), and ``atw_servo`` met it with +0.005 ns. In that run the
request clock moved the ``mul_req_valid`` flop to the first clock buffer, and
the hold repair left -0.062 ns on ``mul_req_valid`` within its 0.35 ns margin.
The other units were run on commit 07f1bf0 (``atw_trace`` also on a commit
with the same RTL but its read address) with the settings above, except the
request clock. The table gives the worst setup slack at the slow corner after
global routing and where each run ended.

============== ======= ============================== ==============================================
Unit           Size    Setup after global routing     End of the run and the mend since
============== ======= ============================== ==============================================
``atw_clk``    default -2.032 ns (``dom_rst_rise``)   Stopped in detailed routing with 51,302
                                                      violations after its first iteration. The
                                                      rise is now formed in ``atw_regs``.
``atw_servo``  small   +0.002 ns                      Stopped in detailed routing with 17,967
                                                      violations after its second iteration. The
                                                      multiplier operands now leave from flops
                                                      (run again on commit a05d441, see above).
``atw_io``     small   -2.914 ns (``div_req_num``)    Stopped in detailed routing with 34,763
                                                      violations after its first iteration. The
                                                      divider request leaves from flops and the
                                                      remainder is registered before the gap
                                                      subtraction. ``div_req_valid`` missed
                                                      by 0.75 ns, which the request clock is for.
``atw_bmca``   small   -0.450 ns (``body_data``)      Stopped in detailed routing with 11,282
                                                      violations after its third iteration. TX
                                                      body words now leave from a register.
``atw_sync``   small   -1.107 ns (``body_data``)      Stopped at the start of detailed routing.
                                                      Body words as in ``atw_bmca``, and the
                                                      roles, domain resets and domain epochs are
                                                      registered at the input. ``mul_req_valid``
                                                      missed by 0.46 ns after clock tree
                                                      synthesis.
``atw_pdelay`` small   not reached                    Global routing stopped in its incremental
                                                      routing after the timing repair with a
                                                      maze-routing heap underflow (GRT-0183) on
                                                      a net of the state memory. After clock tree
                                                      synthesis it missed by 1.35 ns on
                                                      ``body_data``, 0.75 and 0.68 ns on the
                                                      requests and up to 0.39 ns on inputs into
                                                      the state memory, which are mended as in
                                                      ``atw_sync`` and by a registered clock
                                                      identity and request timer restart.
``atw_port``   small   not reached                    Global routing ended with 186 overflows
                                                      (Metal2 90, Metal5 54, Metal4 23, Metal3 19)
                                                      and the flow stopped (GRT-0116).
============== ======= ============================== ==============================================

After clock tree synthesis ``atw_port`` missed setup at 1,005 endpoints, by up
to 4.6 ns, and nothing of it is mended yet. The worst outputs are read data of
SRAM macros that leave the unit without a register (``rec_valid``,
``rec_data``, ``desc_word_data`` and ``reg_rdata``, 4.4 to 4.6 ns), so each
needs an output register and one more cycle on its crossing. Register paths
in the TX side (``u_tx``) and in the editor's rate unit miss by up to 2.8 ns,
and ``txq_ready``, ``desc_valid``, ``s_mac_tx_ready``, ``desc_grant`` and
``body_ready`` by 0.5 to 1.1 ns.

Detailed routing of these units converges slowly on a loaded machine. A run
of ``atw_trace`` on commit 07f1bf0 on 8 cores routed 33,333 nets to no violation
in 25 minutes of detailed routing.

The clock tree of a unit has an insertion delay of 1.1 to 1.6 ns at the slow
corner, which is counted against every output and, through the hold repair
of the 0.4 ns minimum input delay, against every input. Most of the misses
above are outputs that did not come straight from a flop and inputs that feed
deep logic. Tried on the ``atw_servo`` database of commit 07f1bf0 after
clock tree synthesis, the request clock (syn/pnr_request_clock.tcl) raised
the slack of ``mul_req_valid`` from +0.03 to +0.53 ns and left +0.07 ns on
the path from ``mul_req_ready``. It has not yet run through a complete
layout.
