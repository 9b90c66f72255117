Layout
======

Amidships-MCU is placed and routed on ASAP7 with the OpenROAD flow scripts,
from the netlist that synthesis writes. Synthesis gives 88,231 cells for the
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
=====================  ==================================================  =========

The hart holds eleven PMP checks. The one for data accesses is part of the
back end, and the ten on the fetch side sit in ``ams_core`` and are copies of
``ams_pmp``, so its layout stands for them. The reset control, the slot
counter and the wiring of ``ams_core`` and ``ams_top`` are not laid out.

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

The AXI interconnect, the interrupt fabric and the debug module run on
``clk_i``, so their side of a chip port takes 1.5 ns and leaves us 1 ns. A
port between two units is a budget. A path that leaves one unit and ends in
another is timed in full only by the whole chip's synthesis (``make synth``),
so the unit layouts do not prove those paths after layout.

The chip's ``rst_ni`` and ``core_rst_ni`` are asynchronous and go through the
reset synchronizers, so no path from them is timed. This is the only timing
exception. A unit's ``rst_ni`` comes from a synchronizer flop and is timed
like data, recovery and removal included, from placement on. Before placement
the reset nets are not buffered yet, so the floorplan step times data pins
only (``pnr/before_place.tcl``).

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

The gate-level run takes the whole chip as synthesized, starts every flop and
macro word at an unknown value, loads ``muldiv.S`` through the AXI slave port
while the hart is held in reset, releases the hart and reads ``tohost`` back
through the same port. Every control output (the valid and ready signals of
both ports, the debug status, ``sleep_o`` and ``ecc_uncorrectable_o``) must be
known in every cycle from the second cycle of reset on.

Results
-------

The figures below were measured by ``make pnr`` on commit a3a20a6. Slack is
in picoseconds, at 2.5 ns. Cells are standard cells after layout (tie cells
and the buffers of timing repair included, fillers and taps left out), with
their area.

==================  ======  ========  ======  =========  ===========  =====  ============
unit                cells   area um2  macros  nets       unrouted     DRC    equivalence
==================  ======  ========  ======  =========  ===========  =====  ============
``ams_fetch``       46,446     5,833       0     46,762            0      0  proved
``ams_backend``     45,483     5,761       0     47,095            0      0  proved
``ams_irq``          5,732       751       0      5,849            0      0  proved
``ams_pmp``          3,339       350       0      3,982            0      0  proved
``ams_itcm``         3,899       390       8      4,741            0      0  proved
``ams_dtcm``         2,438       263       4      2,935            0      0  proved
``ams_axi_slave``    6,596       809       0      7,157            0      0  proved
``ams_axi_master``   1,091       119       0      1,207            0      0  proved
==================  ======  ========  ======  =========  ===========  =====  ============

==================  ==========  =========  ==========  =========
unit                WC setup    WC hold    BC setup    BC hold
==================  ==========  =========  ==========  =========
``ams_fetch``           +147.0      +51.6      +630.9      +17.2
``ams_backend``          +60.7      +40.1      +140.5      +17.5
``ams_irq``             +569.4      +46.1      +764.3      +18.1
``ams_pmp``             +374.6     +337.9      +668.4     +269.7
``ams_itcm``            +602.3      +48.4      +780.7      +20.5
``ams_dtcm``            +627.5      +47.7      +791.0      +14.9
``ams_axi_slave``       +122.0      +48.8      +162.6      +17.4
``ams_axi_master``       +84.0      +39.0      +142.2      +19.9
==================  ==========  =========  ==========  =========

The back end and the slave port changed after a3a20a6 and were laid out
again on commit 66ece46 (``make pnr PNR_UNITS="ams_backend ams_axi_slave"``):

=================  ======  ========  ======  ===  ========  =======  ========  =======  ============
unit                cells  area um2    nets  DRC  WC setup  WC hold  BC setup  BC hold  equivalence
=================  ======  ========  ======  ===  ========  =======  ========  =======  ============
``ams_backend``    46,200     5,850  47,837    0     +78.1    +68.0    +138.5    +18.5  proved
``ams_axi_slave``   6,896       862   7,457    0    +124.7    +35.7    +163.0    +17.2  proved
=================  ======  ========  ======  ===  ========  =======  ========  =======  ============

No net is left unrouted in either. The other six units did not change after
a3a20a6.

The whole chip met 2.5 ns before layout with 44 ps to spare at a3a20a6, in
the synthesis inside ``make pnr`` (the same as ``make synth``). At 66ece46 it
misses by 29.3 ps, on a path from the fetch queue's head pointer through
issue back to the queue's entries. The gate-level run
of its netlist passes at both commits: ``muldiv.S`` writes 1 to ``tohost`` in
cycle 7959, and no control output is ever unknown.

As a check on the paths between units, the whole chip was also laid out once,
from the same configuration and constraints (``make pnr PNR_UNITS=ams_top``
on commit 9e4e472). It has 115,839 cells and the 12 macros, every one of its
117,555 nets is routed with no DRC violation, and it meets setup by 76.9 ps
(WC) and 521.4 ps (BC) and hold by 67.1 ps (WC) and 16.5 ps (BC). Its
equivalence check was stopped after 12 minutes without an answer, so that
layout is not proved equal to the RTL.

The two large units need many hold buffers (5,667 in the back end and 7,358
in the fetch unit), because the 50 ps clock uncertainty holds for hold checks
as well as for setup. These buffers take both units past 40,000 cells after
layout, although both are under it as synthesized (32,186 and 34,535 cells in
the netlists).

The equivalence proofs of the fetch unit and the back end treat an unknown
value of the RTL (a constant ``'x`` or an index past the end of an array) as
free, as the equivalence check requires for such RTL.
