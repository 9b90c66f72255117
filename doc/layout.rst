Layout
======

Amidships-MCU is placed and routed on ASAP7 with the OpenROAD flow scripts,
from the netlist that synthesis writes. Synthesis gives 90,284 cells for the
whole chip, which is past the 40,000 cells that the specification allows for a
layout in one piece, so we lay the chip out unit by unit. Every unit is
synthesized on its own as the top module, with the same ``pnr/config.mk`` and
the same constraints (``syn/ams_top.sdc``) that ``make synth`` uses for the
whole chip. We chose units rather than reduced sizes because the small
parameters of the proofs (4 BTIC entries, a fetch queue of 2, 8 interrupts)
still left 73,732 cells on commit 9e4e472: much of the logic sits in the PMP
checks and the back end, which those parameters do not shrink.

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
=====================  ==================================================  =========

The hart holds eleven PMP checks. The one for data accesses is part of the
back end, and the ten on the fetch side sit in ``ams_core`` and are copies of
``ams_pmp``, so its layout stands for them. Only the wiring of ``ams_core``
and ``ams_top`` is left out, with the few gates that sit there. In
``ams_top`` these are the ready terms of the TCMs, the slot-use flag, the sum
of corrected errors, ``dbg_running_o``, the flop of ``ecc_uncorrectable_o``
and the interrupt synchronizers (two flops a line), which left ``ams_irq``
after its layout figures below were taken. In ``ams_core`` they are the OR that freezes the hart
and the inverter after each PMP check. The whole chip's synthesis times them.

Constraints
-----------

The clock is 2.5 ns with 50 ps of uncertainty, at the slow corner (WC,
0.63 V, 100 C) and the fast corner (BC, 0.77 V, 25 C). Every data port has a
maximum and a minimum delay, as shares of the period:

==============================================  =========  =========
ports                                           maximum    minimum
==============================================  =========  =========
chip ports (both AXI ports, interrupts, debug,  60 %       5 %
configuration, ``sleep_o``,
``ecc_uncorrectable_o``)
ports between units, and a unit's ``rst_ni``    30 %       5 %
==============================================  =========  =========

The AXI interconnect and the debug module run on ``clk_i``, so their side of
a chip port takes 1.5 ns and leaves us 1 ns, less the uncertainty. The 5 %
minimum stands for the fastest flop and wire on their side. Two maximum
delays add up to more than the period, so a path from a chip input straight
to a chip output cannot meet timing. The design has none. Such a path would
miss by at least 550 ps, and the whole chip's worst path after synthesis
meets timing with 198.7 ps to spare.

The interrupt lines are asynchronous, and each passes through a two-flop
synchronizer in ``ams_top``. They still carry the chip budget, which bounds
the wire from the pin to the first flop. We tried a false path
on them instead, and the whole chip came out of synthesis 172 ps slower at the
same RTL (-201.1 ps against -29.3 ps), so they keep the budget.

A port between two units is a budget. A path that leaves one unit and ends in
another is timed in full only by the whole chip's synthesis (``make synth``),
so the unit layouts do not prove those paths after layout.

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
default). A unit takes from half a minute to a few minutes.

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
known in every cycle from the second cycle of reset on.

Results
-------

The figures below were measured by ``make pnr`` on commit 12e4261, those of
the fetch unit on commit 65a19a0, and those of the ITCM and the slave port on
commit 0eee598. Commit 65a19a0 holds the fetch RTL of f56af4c (the next state
built for each issue count). Commit 0eee598 holds the slave port's RTL of
7638009 (WRAP bursts of other lengths run as INCR) and the ITCM with each
bank's write enable qualified by its bank. Both have the same constraints and
layout scripts as 12e4261. Slack is in picoseconds, at 2.5 ns, and includes
the recovery and removal checks of the reset pins. Cells are standard cells
after layout (tie cells and the buffers of timing repair included, fillers
and taps left out), with their area.

====================  ======  ========  ======  ======  ========  =====  ============
unit                   cells  area um2  macros    nets  unrouted    DRC  equivalence
====================  ======  ========  ======  ======  ========  =====  ============
``ams_fetch``         47,383     6,002       0  47,826         0      0  proved
``ams_backend``       45,972     5,812       0  47,609         0      0  proved
``ams_irq``            5,731       751       0   5,848         0      0  proved
``ams_pmp``            3,339       350       0   3,982         0      0  proved
``ams_itcm``           3,824       389       8   4,666         0      0  proved
``ams_dtcm``           2,436       260       4   2,933         0      0  proved
``ams_axi_slave``      7,028       871       0   7,589         0      0  proved
``ams_axi_master``     1,093       119       0   1,209         0      0  proved
``ams_reset_ctrl``        31       3.7       0      34         0      0  proved
``ams_slot_counter``      42       4.8       0      47         0      0  proved
====================  ======  ========  ======  ======  ========  =====  ============

====================  ==========  =========  ==========  =========
unit                    WC setup    WC hold    BC setup    BC hold
====================  ==========  =========  ==========  =========
``ams_fetch``             +131.3      +88.5      +570.5      +17.7
``ams_backend``            +79.1      +56.0      +138.5      +17.9
``ams_irq``               +581.1      +45.1      +772.9      +17.6
``ams_pmp``               +374.6     +337.9      +668.4     +269.7
``ams_itcm``              +647.4      +56.9      +802.7      +20.5
``ams_dtcm``              +608.6      +46.7      +781.2      +19.1
``ams_axi_slave``         +125.2      +32.0      +163.3      +17.8
``ams_axi_master``         +83.9      +40.6      +142.3      +19.9
``ams_reset_ctrl``       +1416.3     +102.0     +1570.8      +20.9
``ams_slot_counter``      +828.7      +38.6      +892.0      +21.6
====================  ==========  =========  ==========  =========

Layouts made before 12e4261 had no recovery or removal checks after the
floorplan. Timed with them afterwards, the a3a20a6 layouts of the fetch
unit, the back end and both TCMs missed removal, by up to 101.2 ps in the
ITCM at WC, and so did the first layout of the reset control. Each unit was
therefore laid out again.

The whole chip met 2.5 ns before layout with 44 ps to spare at a3a20a6, in
the synthesis inside ``make pnr`` (the same as ``make synth``). At 66ece46
and at 12e4261, which holds the same RTL, it missed by 29.3 ps, on a path
from the fetch queue's head pointer through issue back to the queue's
entries. On 65a19a0, with the new fetch queue, that path is no longer among
the five worst, and the chip missed by 22.7 ps on a path from the BTIC's fill
count to the row register of both ITCM banks (``read_row_q``). On 0eee598,
where each ITCM bank's write enable is qualified by its bank, the chip meets
2.5 ns with 198.7 ps to spare. Its worst path runs from the BTIC's fill count
to the data register of the ITCM's scrubber (``data_q``), and the next ones
from ``s_axi_awvalid_i`` to the slave port's burst register (``burst_q``).
The netlist has 2,242 more cells than on 65a19a0, and paths far from the ITCM
came out faster too. The load-store unit's held word (``mem_held_word_q``),
which met by 48.7 ps on 65a19a0, is no longer among the five worst. The
gate-level run of the netlist of 0eee598 passes: ``muldiv.S`` writes 1 to
``tohost`` in cycle 7959, and no control output is ever unknown.

As a check on the paths between units, the whole chip was also laid out once,
from the same configuration and constraints (``make pnr PNR_UNITS=ams_top``
on commit 9e4e472). It has 115,839 cells and the 12 macros, every one of its
117,555 nets is routed with no DRC violation, and it meets setup by 76.9 ps
(WC) and 521.4 ps (BC) and hold by 67.1 ps (WC) and 16.5 ps (BC), without
recovery and removal checks after the floorplan. Its equivalence check was
stopped after 12 minutes without an answer, so that layout is not proved
equal to the RTL.

The two large units need many hold buffers (7,105 in the back end and
12,417 in the fetch unit), because the 50 ps clock uncertainty holds for hold
and removal checks as well as for setup. These buffers take both units past
40,000 cells after layout, although both are under it as synthesized (34,368
cells in the back end's netlist and 31,855 in the fetch unit's).

The equivalence proofs of the fetch unit and the back end treat an unknown
value of the RTL (a constant ``'x`` or an index past the end of an array) as
free, as the equivalence check requires for such RTL.
