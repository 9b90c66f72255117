Layout
======

Amidships-MCU is placed and routed on ASAP7 with the OpenROAD flow scripts,
from the netlist that synthesis writes. Synthesis gives 180,074 cells for the
whole chip with the checker hart (90,284 without it), which is far past the
40,000 cells that the specification allows for a layout in one piece, so we
lay the chip out unit by unit. Every unit is synthesized on its own as the top
module, with the same ``pnr/config.mk`` and the same constraints
(``syn/ams_top.sdc``) that ``make synth`` uses for the whole chip. We chose
units rather than reduced sizes because the small parameters of the proofs (4
BTIC entries, a fetch queue of 2, 8 interrupts) still left 73,732 cells on
commit 9e4e472 for one hart: much of the logic sits in the PMP checks and the
back end, which those parameters do not shrink.

Units
-----

=====================  ==================================================  =========
unit                   contents                                            macros
=====================  ==================================================  =========
``ams_fetch``          IF1 to IF3, BTIC, lookahead decoder, fetch queue,   none
                       aligner
``ams_backend``        issue, ALUs, multiplier, divider, load-store unit,  none
                       CSRs, commit and traps, debug
``ams_irq``            interrupt controller                                none
``ams_pmp``            one PMP check                                       none
``ams_itcm``           ITCM banks, arbiter, initializer, scrubber          8
``ams_dtcm``           DTCM, arbiter, initializer, scrubber                4
``ams_axi_slave``      AXI4 slave port                                     none
``ams_axi_master``     AXI4 master port                                    none
``ams_reset_ctrl``     reset synchronizers, hart reset and request block   none
``ams_slot_counter``   slot counter and slot hold                          none
``ams_lockstep``       checker hart's delay lines, compare, sticky error   none
                       and groups, self-test
=====================  ==================================================  =========

The hart holds eleven PMP checks. The one for data accesses is part of the
back end, and the ten on the fetch side sit in ``ams_core`` and are copies of
``ams_pmp``, so its layout stands for them. Only the wiring of ``ams_core``
and ``ams_top`` is left out, with the few gates that sit there. In
``ams_top`` these are the ready terms of the TCMs, the slot-use flag, the sum
of corrected errors, ``dbg_running_o``, the flop of ``ecc_uncorrectable_o``
and the interrupt synchronizers (two flops a line). In ``ams_core`` they are
the OR that freezes the hart and the inverter after each PMP check. The whole
chip's synthesis times them.

The checker hart (``u_checker_core``) is a second ``ams_core`` and has no
layouts of its own. It reuses the layouts of the fetch unit, the back end,
the interrupt controller and the PMP check, whose port budgets are set for
the places of both harts (see below). The lockstep unit is laid out as a unit
of its own.

Constraints
-----------

The clock is 2.5 ns at the slow corner (WC, 0.63 V, 100 C) and the fast
corner (BC, 0.77 V, 25 C). Setup is checked with 50 ps of clock uncertainty
and hold with 20 ps. A hold check compares one clock edge with itself, so
jitter cancels, and after clock tree synthesis the skew is in the propagated
clock. Hold repair still aims at 20 ps above zero (``HOLD_SLACK_MARGIN``).
Every data port has a maximum and a minimum delay:

=================================================  ====================  =========
ports                                              maximum               minimum
=================================================  ====================  =========
chip ports (every data pin of the chip, and in a   60 % of the period    5 %
unit its AXI, debug, configuration and
``sleep_o`` ports)
ports between units                                from the port budget  5 %
                                                   file
a unit's ``rst_ni`` and the other reset ports      50 % of the period    5 %
between units
a port between units with no timed path in the     none                  5 %
whole chip
=================================================  ====================  =========

The AXI interconnect and the debug module run on ``clk_i``, so their side of
a chip port takes 1.5 ns and leaves us 1 ns, less the uncertainty. The 5 %
minimum stands for the fastest flop and wire on their side. Two maximum
delays add up to more than the period, so a path from a chip input straight
to a chip output cannot meet timing. The design has none.

The interrupt lines are asynchronous, and each passes through a two-flop
synchronizer in ``ams_top``. At the chip's pins they still carry the chip
budget, which bounds the wire from the pin to the first flop. We tried a false
path on them instead, and the whole chip came out of synthesis 172 ps slower
at the same RTL (-201.1 ps against -29.3 ps), so they keep the budget. The
interrupt controller's ``irq_i`` now comes from those flops, so it is a port
between units.

Port budgets
~~~~~~~~~~~~

A path that leaves one unit and enters another is checked in two layouts,
and the two checks must add up to one cycle. Each bit of a port between
units therefore has one due time, the time after the clock edge by which the
driving unit must have it there. The reading unit takes the due time as its
input delay. The driving unit takes the rest of the cycle, less the setup
uncertainty, as its output delay, because its own check takes the
uncertainty off once more. Both layouts together then check exactly one
cycle less the uncertainty, as the whole chip's timing does.

The due times come from the whole chip. ``make pnr-budgets`` synthesizes the
chip with every unit kept in place at its own ports, times that netlist at
the slow corner with OpenSTA, and writes ``syn/unit_budgets.sdc``, which is
committed. For each port bit it takes the cell that drives the net, with its
arrival a and the slack s of the worst path through it. That path may take
T = 2,450 ps and takes T - s. An even split of the slack (a + s/2) gives a
unit that the path only passes through, such as the back end between the
fetch queue and its pointers, none of the slack. Stretching the path to T
(a T / (T - s)) gives almost none to a short piece at either end, such as
the flop of the lockstep unit behind a checker hart output. The due time is
the mean of the two. For example, a bit that arrives at 1,000 ps on a path
with 200 ps of slack is due at (1,100 + 1,088.9) / 2 = 1,094.4 ps. Both rules
rise with the arrival and with the required time, so a bit behind a gate in
``ams_top`` is never due before the bit that drives it.

The netlist holds no wire. The wires inside a unit come out of its share of
the slack, and the wire between two units counts as zero, because the
budget file stands for abutted units. A bit wired straight to a chip input
is due at that input's delay (1,500 ps). The reset nets are left out of the
timing, since they reach thousands of clear pins with no buffer before
layout, and are due at half the period. A bit with no timed path in the
whole chip (a constant, or an output that nothing reads, such as the back
end's commit trace) has no entry and gets no maximum delay.

A unit with several places (the PMP check, and every unit of the checker
hart) takes the latest due time of any place on each input and the earliest
on each output. The PMP check has no clock, and there the latest input and the
earliest output of different places would leave no room at all. It has only
paths from inputs to outputs, which take the same time whenever the inputs
come, so each input is bounded only by the narrowest time that any place
leaves between it and the earliest output of that place. Its outputs are due
at the end of the cycle and each input that much earlier.

The budget file must be made again (``make pnr-budgets``) after a change of
the RTL that moves timing between units.

Resets and macros
~~~~~~~~~~~~~~~~~

The chip's ``rst_ni`` and ``core_rst_ni`` are asynchronous. They reach only
the reset control, where ``rst_ni`` clears both flops of a reset synchronizer
and ``core_rst_ni`` enters a two-flop synchronizer, so no path from either is
timed. The reset control's own layout sees the same two pins and carries the
same false path. This is the only timing exception. A unit's ``rst_ni`` comes
from a synchronizer flop and is timed like data, recovery and removal
included, from placement on. Before placement the reset nets are not buffered
yet, so the floorplan step times data pins only (``pnr/before_place.tcl``).
The floorplan's constraints, as written for the later steps, carry that
setting along, so ``pnr/after_floorplan.tcl`` turns the checks on again
before they are written.

The TCM macros (``fakeram7_2048x39``) come in as extra LEF and Liberty files,
with the same Liberty view at both corners, a 2 um halo, and no GDS of their
own.

Running it
----------

``make pnr`` synthesizes each unit, places and routes it, proves the routed
netlist equal to the RTL, runs the whole chip's netlist in the simulator, and
prints the figures. It fails when a report or one of its sections is missing,
when a line of it does not parse, or when a unit misses one of these: every
net routed, no DRC violation left by the router, setup and hold slack of zero
or more at both corners, and an equivalence proof. ``PNR_UNITS`` picks units
(``make pnr PNR_UNITS=ams_irq``), and ``PNR_CORES`` sets the cores (3 by
default). A unit takes from half a minute to a few minutes. The figures
include the hold buffers, which hold repair names ``hold1``, ``hold2`` and so
on, counted in the finished layout.

The equivalence check first lets registers move freely. The reset control
clears some of its flops from its own synchronizer flops, and such a flop
cannot be paired while registers are free, so the check gives no answer
there. It then compares the reset control again register by register, and
every clear must come from an input or a synchronizer.

The gate-level run takes the whole chip as synthesized, starts every flop and
macro word at an unknown value, loads ``muldiv.S`` through the AXI slave port
while the hart is held in reset, releases the hart and reads ``tohost`` back
through the same port. Every control output (the valid and ready signals of
both ports, the debug status, ``sleep_o`` and ``ecc_uncorrectable_o``) must be
known in every cycle from the second cycle of reset on, and
``lockstep_error_o`` must be known and low in every one of those cycles. The
run is made with ``LOCKSTEP`` at 1, the default, so the netlist holds both
harts and the lockstep unit.

Results
-------

The figures below were measured by ``make pnr``. The fetch unit and the back
end were laid out on commit 5304c4d, the PMP check on commit 04c9519 and
the other units on commit d492c74. The budget files of the three commits
differ only in the PMP check's entries and in the reset ports, and 5304c4d
also drops the maximum delay of a bit with no timed path. None of the
failing paths of the units laid out on d492c74 starts or ends at such a
bit. All three hold the interrupt controller without its synchronizers, the
back end with the register-file write ports brought out, and the lockstep
unit. Slack is in
picoseconds, at 2.5 ns, and includes the recovery and removal checks of the
reset pins. Cells are standard cells after layout (tie cells and the buffers
of timing repair included, fillers and taps left out), with their area. The
figures before are those of the previous layouts, with 30 % budgets on both
sides and 50 ps of hold uncertainty (commits 12e4261, 65a19a0 and 0eee598,
at the RTL of that time), and their hold buffers were counted in the same way
from those layouts.

====================  ============  ======  ===================  ============  ========  ======  ======  ========  =====  ===========
unit                  cells before   cells  hold buffers before  hold buffers  area um2  macros    nets  unrouted    DRC  equivalence
====================  ============  ======  ===================  ============  ========  ======  ======  ========  =====  ===========
``ams_fetch``               47,383  36,463               12,417         2,235     5,120       0  36,965         0      0  proved
``ams_backend``             45,972  38,617                7,105         1,263     5,231       0  40,376         0      0  proved
``ams_irq``                  5,731   4,190                1,083            87       586       0   4,309         0      0  proved
``ams_pmp``                  3,339   3,025                    0             0       325       0   3,668         0      0  proved
``ams_itcm``                 3,824   6,847                1,085         3,834       674       8   7,689         0      0  proved
``ams_dtcm``                 2,436   2,220                  315           493       239       4   2,717         0      0  proved
``ams_axi_slave``            7,028   5,758                1,226            55       753       0   6,319         0      0  proved
``ams_axi_master``           1,093     798                  222             1        97       0     914         0      0  proved
``ams_reset_ctrl``              31      23                   12             4       3.0       0      26         0      0  proved
``ams_slot_counter``            42      34                    7             1       4.2       0      39         0      0  proved
``ams_lockstep``               new  21,373                  new         6,757     2,590       0  23,526         0      0  proved
====================  ============  ======  ===================  ============  ========  ======  ======  ========  =====  ===========

====================  ==========  =========  ==========  =========
unit                    WC setup    WC hold    BC setup    BC hold
====================  ==========  =========  ==========  =========
``ams_fetch``             -161.4      +53.6       -25.1      +19.3
``ams_backend``           -159.2      +44.1      -127.5      +19.6
``ams_irq``                +11.1      +31.2      +125.8      +21.0
``ams_pmp``                -31.3     +271.4       +54.9     +188.3
``ams_itcm``              -619.2     -135.6      -192.4      -70.5
``ams_dtcm``               -22.6      +62.1       +62.4      +25.6
``ams_axi_slave``          -20.7      +44.8       +11.5      +20.8
``ams_axi_master``          -3.7      +62.1       +57.6      +25.5
``ams_reset_ctrl``         +95.5      +74.8      +196.5      +24.0
``ams_slot_counter``        -7.1      +68.2       +24.1      +24.9
``ams_lockstep``           -58.5      -45.9       +63.2       -2.8
====================  ==========  =========  ==========  =========

Every net of every unit is routed, the router leaves no DRC violation, and
every routed netlist is proved equal to its RTL. Only ``ams_irq`` and
``ams_reset_ctrl`` meet setup and hold at both corners. The misses below are
open, each with the worst path of the check that fails:

====================  ========  =======  =================================================
unit                  check     slack    worst path
====================  ========  =======  =================================================
``ams_fetch``         WC setup   -161.4  flop ``btic_check_addr_o[0]`` to its port
``ams_fetch``         BC setup    -25.1  the same
``ams_backend``       WC setup   -159.2  ``irq_csr_hit_i`` to ``slot_hold_o``
``ams_backend``       BC setup   -127.5  the same
``ams_pmp``           WC setup    -31.3  ``cfg_i[121]`` to ``allow_o``
``ams_itcm``          WC setup   -619.2  even bank's ``read_row_q`` to ``even_rdata_o[0]``
``ams_itcm``          BC setup   -192.4  odd bank's macro to ``odd_rdata_o[61]``
``ams_itcm``          WC hold    -135.6  ``slave_req_i[53]`` to a macro pin
``ams_itcm``          BC hold     -70.5  ``data_req_i[53]`` to a macro pin
``ams_dtcm``          WC setup    -22.6  ``read_row_q`` to ``rdata_o[61]``
``ams_axi_slave``     WC setup    -20.7  ``itcm_gnt_i`` to ``itcm_write_done_o``
``ams_axi_master``    WC setup     -3.7  ``state_q[0]`` to ``rsp_o[8]``
``ams_slot_counter``  WC setup     -7.1  ``hold_i`` to ``slot_o``
``ams_lockstep``      WC setup    -58.5  input line's second flop to ``checker_in_o[7]``
``ams_lockstep``      WC hold     -45.9  ``main_out_i[196]`` to its first flop
``ams_lockstep``      BC hold      -2.8  input line's first flop to its second
====================  ========  =======  =================================================

Every setup miss is on a path that enters or leaves the unit, where the
budgets leave less time than the 30 % did. Most of them leave the unit from
a flop or a macro, and there the clock tree costs the unit its own latency,
because the port delays count from the clock edge at ``clk_i`` while the
flops see the edge after the tree. The launching flops of these misses see
it 59 ps (master port) to 598 ps (ITCM) late, which is about as much as the
miss or more. In the whole chip the tree delays both ends alike. The next
step is a network latency on ``core_clk`` (``set_clock_latency``) near the
units' own, so that the port delays follow the tree, together with a minimum
input delay that counts from the same edge. A trial layout of the master port
with a network latency of 60 ps on ``core_clk``, near its own 59 ps, met
setup by 16.8 ps (WC) and 59.9 ps (BC) and hold by 64.3 ps (WC) and 25.2 ps
(BC). That setting is not in the constraints yet.

The rest are paths that only pass through the unit (the back end from the
interrupt controller's CSR hit to the slot hold, the slot counter's hold, the
slave port's grant to its write notice) or the PMP check, which is left
only 137.8 ps from ``cfg_i`` to ``allow_o`` at its tightest place, because a
configuration flop is read by every place and its worst path is not the one
through this check. The hold misses of the ITCM and the lockstep unit are
inputs wired straight to flops or macro pins, where hold repair stopped at
its limit of buffers. No RTL change has been tried on any of these paths.

Hold buffers fell from 23,472 to 7,973 over the ten units that were laid
out before, and the lockstep unit adds 6,757. With 20 ps of hold
uncertainty the fetch unit and the back end now stay under 40,000 cells after
layout. Only the TCMs need more hold buffers than before.

Whole chip
~~~~~~~~~~

The whole chip's synthesis (``make synth``, the same as the one inside
``make pnr``) meets 2.5 ns at the slow corner. With one hart (commit 3865156,
before the lockstep unit was wired in) it has 90,284 cells, an area of
53,181 um2 and 198.7 ps to spare, as before, with its worst path from the
BTIC's fill count to the data register of the ITCM's scrubber. With both
harts and the lockstep unit (commit 451ac43, ``LOCKSTEP`` at 1, in
``make pnr-gates``) it has
180,074 cells, an area of 66,313 um2 and 88.4 ps to spare. Its worst path
runs in the checker hart's fetch queue, from the head pointer to the entries.

The gate-level run of the netlist of 451ac43 passes: ``muldiv.S`` writes 1 to
``tohost`` in cycle 7959, no control output is ever unknown, and
``lockstep_error_o`` is 0 in every cycle from the second cycle of reset on.
To see that the check can fail, a copy of the testbench forced
``lockstep_error_o`` to x for cycles 7000 to 7002 and to 1 for cycles 7003 to
7005. That run reported each of the six cycles and failed.

The equivalence proofs of the fetch unit and the back end treat an unknown
value of the RTL (a constant ``'x`` or an index past the end of an array) as
free, as the equivalence check requires for such RTL.

As a check on the paths between units, the whole chip was once laid out in
one piece, with one hart and the old budgets (``make pnr PNR_UNITS=ams_top``
on commit 9e4e472). It had 115,839 cells and the 12 macros, every net routed
with no DRC violation, and met setup by 76.9 ps (WC) and 521.4 ps (BC) and
hold by 67.1 ps (WC) and 16.5 ps (BC), without recovery and removal checks
after the floorplan. Its equivalence check was stopped after 12 minutes
without an answer, so that layout is not proved equal to the RTL.
