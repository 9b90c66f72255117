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

Clock edge of the budgets
~~~~~~~~~~~~~~~~~~~~~~~~~

The due times count from the clock edge that the flops see, not from the
edge at ``clk_i``. In the chip one balanced tree feeds every unit, so the
flop on the far side of a port sees the edge at the same time as the flops
of the unit that we lay out. Every port delay of a port between units
(maximum and minimum, and the unit's ``rst_ni``) is therefore given with
``-reference_pin`` at the clock pin of one of the unit's own flops, the first
by name, for example ``cycle_q[0]`` in the back end. Macros are not chosen,
because the tree can reach their clock pins at other times than the flops.

Before clock tree synthesis the clock at that pin is ideal, so synthesis and
placement see the same constraints as before. After it the edge of the ports
follows the unit's own tree, at each corner, and the figure that is used is
the insertion delay that the tree of the same layout gives that flop. It is
not a fixed number. Both sides of a path between units count from the edge at
their own flops, which in the chip is one edge, so the two checks still add up
to one cycle less the setup uncertainty. A path that passes straight through
a unit has both of its delays moved by the same amount. The clock itself is
not changed, and no path gets an exception. Chip ports still count from
``clk_i``, since their other side is off the chip.

The reference flops and the clock arrival at them in the layouts of the
results below are these. The two figures of a corner are the early and the
late arrival, because the router takes the wires of the tree at their lower
and upper coupling. The PMP check has no clock and no reference flop, and the
reset control's only timed ports are outputs.

====================  ==========================  ==============  ==============
unit                  reference flop              WC ps           BC ps
====================  ==========================  ==============  ==============
``ams_fetch``         ``btic_check_addr_o[0]``    144.7 to 164.6  89.5 to 101.0
``ams_backend``       ``cycle_q[0]``              151.7 to 172.4  94.7 to 107.6
``ams_irq``           ``chain_q``                 90.3 to 99.1    50.7 to 55.0
``ams_itcm``          ``u_capture.capture_q[0]``  207.6 to 218.6  116.3 to 121.8
``ams_dtcm``          ``u_capture.capture_q[0]``  134.6 to 151.7  79.5 to 89.6
``ams_axi_slave``     ``dtcm_ecc_q[0]``           73.0 to 84.9    44.1 to 50.9
``ams_axi_master``    ``aw_done_q``               61.2 to 66.9    33.2 to 35.7
``ams_reset_ctrl``    ``hart_rst_n_q``            24.1            12.7
``ams_slot_counter``  ``count_q[0]``              24.6 to 27.0    13.0 to 14.0
``ams_lockstep``      ``u_compare.error_q``       129.2 to 146.1  79.4 to 89.4
====================  ==========================  ==============  ==============

We first tried one network latency on ``core_clk`` (60 ps in the trial of
the master port), but a fixed figure cannot follow both corners. At the
fast corner the tree takes a little over half of its time at the slow corner
(35 ps against 62 ps to the master port's latest flop in the first layouts),
so a figure that is right at one corner would move the other corner's ports
by tens of picoseconds, and by over 250 ps in the ITCM of the first layouts.

The router times the reference flop's clock late at the launch and early at
the capture, and it gives no credit for the common part of the two clock
paths, since the path starts and ends at ports. A path from an input straight
to an output therefore pays the spread of the table (2 to 21 ps at the slow
corner) although no flop of the unit is on it. The skew between another flop
and the reference flop counts in full, as it would between two flops of the
chip.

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

The figures below were measured by ``make pnr`` on commit cbf41fe, with the
port delays counted from a flop of each unit. Slack is in picoseconds, at
2.5 ns, and includes the recovery and removal checks of the reset pins. Cells
are standard cells after layout (tie cells and the buffers of timing repair
included, fillers and taps left out), with their area. The first layouts
with port budgets, which counted the port delays from the edge at ``clk_i``,
were made on commits 5304c4d (fetch unit and back end), 04c9519 (PMP check)
and d492c74 (the other units), and their cells and hold buffers are given for
comparison. Hold buffers are counted in the finished layout by their names
(``hold1``, ``hold2`` and so on).

====================  ===========  ======  ==================  ============  ========  ======  ======  ========  ===  ===========
unit                  cells first   cells  hold buffers first  hold buffers  area um2  macros    nets  unrouted  DRC  equivalence
====================  ===========  ======  ==================  ============  ========  ======  ======  ========  ===  ===========
``ams_fetch``              36,463  35,962               2,235         1,370     5,077       0  36,465         0    0       proved
``ams_backend``            38,617  37,797               1,263           744     5,157       0  39,561         0    0       proved
``ams_irq``                 4,190   4,092                  87             2       578       0   4,211         0    0       proved
``ams_pmp``                 3,025   3,025                   0             0       325       0   3,668         0    0       proved
``ams_itcm``                6,847   2,745               3,834             0       305       8   3,587         0    0       proved
``ams_dtcm``                2,220   1,841                 493             0       204       4   2,338         0    0       proved
``ams_axi_slave``           5,758   5,763                  55            62       753       0   6,324         0    0       proved
``ams_axi_master``            798     800                   1             5        97       0     916         0    0       proved
``ams_reset_ctrl``             23      23                   4             4       3.0       0      26         0    0       proved
``ams_slot_counter``           34      34                   1             1       4.2       0      39         0    0       proved
``ams_lockstep``           21,373  16,796               6,757         2,185     2,245       0  18,949         0    0       proved
====================  ===========  ======  ==================  ============  ========  ======  ======  ========  ===  ===========

====================  ========  =======  ========  =======
unit                  WC setup  WC hold  BC setup  BC hold
====================  ========  =======  ========  =======
``ams_fetch``            -62.1    +65.3     +70.4    +20.0
``ams_backend``         -206.2    +52.7    -154.0    +19.6
``ams_irq``              +79.8    +69.9    +148.1    +21.2
``ams_pmp``              -31.3   +271.4     +54.9   +188.3
``ams_itcm``             -21.0    +77.4     +22.5    +24.8
``ams_dtcm``              -3.0    +74.2     +75.7    +23.4
``ams_axi_slave``        -37.0    +47.5      +3.0    +20.6
``ams_axi_master``       +28.0    +55.5     +59.8    +25.3
``ams_reset_ctrl``      +122.1    +74.8    +210.2    +24.0
``ams_slot_counter``      -9.5    +76.5     +23.1    +24.9
``ams_lockstep``         +74.3    +57.9    +111.7    +17.6
====================  ========  =======  ========  =======

Every net of every unit is routed, the router leaves no DRC violation, and
every routed netlist is proved equal to its RTL. Four units meet setup and
hold at both corners: the interrupt controller, the master port, the reset
control and the lockstep unit. Hold is met in every unit at both corners,
and the hold buffers fell from 14,730 to 4,373 over the eleven units. The
other units miss setup at the slow corner only, except the back end, which
misses it at both.

Hold repair
~~~~~~~~~~~

In the first layouts hold repair stopped in the ITCM and the lockstep unit
at its cap on buffers, a fifth of the unit's cells, which the flow scripts
leave at the resizer's default. It needed that many because the minimum delay
of every input (5 % of the period) counted from the ideal edge, while the
flops and macro pins behind the inputs saw the clock 126 to 603 ps later after
the tree, so each such path had to be padded by hundreds of picoseconds. The
cap was reached at 1,750 buffers in the ITCM and 3,070 in the lockstep unit.
Now that the inputs count from a flop of the unit, those paths need no
padding, and hold repair finishes under the cap in every unit. The ITCM
needs no hold buffer at all, and the lockstep unit needs 2,185.
``HOLD_SLACK_MARGIN`` and the hold uncertainty are unchanged, and no variable
of the flow scripts had to be changed.

Open misses
~~~~~~~~~~~

The misses below are open. Each is listed with the worst path of the check
that fails, and with the slack of the same check in the first layouts with
port budgets.

====================  ========  =======  ======  ====================================================
unit                  check       slack   first  worst path
====================  ========  =======  ======  ====================================================
``ams_fetch``         WC setup    -62.1  -161.4  ``id_issue_cnt_i[1]`` to the fetch queue's ``entry_q``
``ams_backend``       WC setup   -206.2  -159.2  ``irq_csr_hit_i`` to ``slot_hold_o``
``ams_backend``       BC setup   -154.0  -127.5  the same
``ams_pmp``           WC setup    -31.3   -31.3  ``cfg_i[121]`` to ``allow_o``
``ams_itcm``          WC setup    -21.0  -619.2  ``fetch_req_i[26]`` to ``slave_gnt_o``
``ams_dtcm``          WC setup     -3.0   -22.6  ``data_req_i[78]`` to ``snoop_o[78]``
``ams_axi_slave``     WC setup    -37.0   -20.7  ``itcm_gnt_i`` to ``itcm_write_done_o``
``ams_slot_counter``  WC setup     -9.5    -7.1  ``hold_i`` to ``slot_o``
====================  ========  =======  ======  ====================================================

The first layouts with port budgets gave these figures for the same units:

====================  ========  =======  ========  =======
unit                  WC setup  WC hold  BC setup  BC hold
====================  ========  =======  ========  =======
``ams_fetch``           -161.4    +53.6     -25.1    +19.3
``ams_backend``         -159.2    +44.1    -127.5    +19.6
``ams_pmp``              -31.3   +271.4     +54.9   +188.3
``ams_itcm``            -619.2   -135.6    -192.4    -70.5
``ams_dtcm``             -22.6    +62.1     +62.4    +25.6
``ams_axi_slave``        -20.7    +44.8     +11.5    +20.8
``ams_slot_counter``      -7.1    +68.2     +24.1    +24.9
====================  ========  =======  ========  =======

Most open misses are paths that pass straight through the unit, from an
input to an output with a few gates between. Such a path gets the window
between two due times that the budget file takes from two different worst
paths of the whole chip, so the window can be narrower than the gates and
the two port buffers of the layout, or even negative. In the back end, for
example, ``irq_csr_hit_i`` is due at 763.7 ps and ``slot_hold_o`` at
665.7 ps, so no layout can meet that path. The pass-through paths also pay
the early and late spread of the reference flop's clock (see above), which is
part of why the slot counter, the slave port and the back end came out worse
than in the first layouts. The other misses enter a unit late and end at a
flop: the fetch unit's ``id_issue_cnt_i``, which is due at 1,893.7 ps and
has about 600 ps of logic behind it in the fetch queue, and in the back end
``itcm_snoop_i[78]`` into the load-store unit's ``mem_held_word_q``
(-38.9 ps at the slow corner). The PMP check has no clock, so the new rule
does not touch it, and its layout is the same as before.

We found no small change of the RTL that shortens these paths without adding
a cycle, so the RTL is unchanged. The next step for the budgets is a window
rule for the paths through a unit, such as the PMP check already has, which
the budget script does not yet apply to units with a clock.

Whole chip
~~~~~~~~~~

The whole chip's synthesis (``make synth``) runs at the synthesis tool's
high effort, while the units and the netlist of the gate-level run in
``make pnr`` are synthesized at medium effort. With one hart (commit 3865156,
medium effort, before the lockstep unit was wired in) it has 90,284 cells, an
area of 53,181 um2 and 198.7 ps to spare, with its worst path from the BTIC's
fill count to the data register of the ITCM's scrubber. With both harts and
the lockstep unit at medium effort it met 2.5 ns by 88.4 ps on commit 451ac43
(180,074 cells), and missed it by 61.6 ps on commit cbf41fe (173,813 cells),
in the checker hart's divider, from the execute stage's ``ex_q`` to
``divisor_triple_q``. The same path in the main hart met, so the two
identical harts came out of synthesis differently. At high effort
(``make synth`` on commit 731960d) the whole chip has 173,500 cells, an area
of 65,772 um2 and 117.6 ps to spare, and its worst path ends in the checker
hart's ``ex_q``. The gate-level run of the medium-effort netlist of cbf41fe
passes, with ``tohost`` written in cycle 7959.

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
