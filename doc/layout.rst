Layout
======

Amidships-MCU is placed and routed on ASAP7 with the OpenROAD flow scripts in
one piece: both harts with their FPUs, the lockstep unit, the TCMs with their
twelve SRAM macros, the bus ports and the reset control, from one netlist of
the whole chip, one configuration (``pnr/config.mk``) and the chip's own
constraints (``syn/ams_top.sdc``). Timing is signed off on this layout at the
slow corner (WC, 0.63 V, 100 C) and the fast corner (BC, 0.77 V, 25 C).

The specification lets a block of more than 40,000 cells be laid out at
reduced sizes or unit by unit, but it does not require either, and it does not
forbid one layout of the whole. The router takes the chip's cells from
netlist to GDS in 20 to 40 minutes on three cores, so we lay the
chip out whole at full size. Earlier releases read that limit as a cap on one
layout and laid the chip out as twelve units under port budgets (see *Earlier
layouts* below).

Synthesis
---------

Synthesis reads the whole design with ``ams_top`` as the top module, at the
slow corner with RVT cells, at high effort, and writes one flat netlist.
Registers keep the polarity of the RTL, so that the equivalence check can pair
them. Registers that are constant or equal to another are kept as well, so
that the flat netlist and the netlist with the units kept (see
*Equivalence*) hold the same registers. That costs about 500 flops, and on
the RTL of release 1.4 the estimate of this synthesis misses 2.5 ns by
61.9 ps on a path into the FPU's EX to MEM register, which the layout's
repair closes (see *Results*). The steps of synthesis are kept as hints for
the equivalence check.

We also tried to lay out the chip with the units kept as modules of their
own. With ``ams_core`` and the seven other units of ``ams_top`` kept at their
ports, the synthesis estimate missed 2.5 ns by 633.5 ps, on a path from the
fetch queue's ``head_ptr_q`` back to itself. The flat netlist of the same RTL
met it by 129.1 ps, so the chip is laid out flat, and the netlist with the
units kept serves the equivalence proof alone.

Floorplan
---------

The flow's own steps do the floorplan, and our settings are these:

=========================  ==========  ===============================================
variable                   value       effect
=========================  ==========  ===============================================
``CORE_UTILIZATION``       40          cells and macros fill 40 % of the core
``CORE_ASPECT_RATIO``      1           square core
``CORE_MARGIN``            2           2 um between core and die
``PLACE_DENSITY``          0.60        target density of global placement
``MACRO_PLACE_HALO``       2 2         2 um kept free around every macro
``HOLD_SLACK_MARGIN``      20          hold repair aims at 20 ps above zero
=========================  ==========  ===============================================

The twelve TCM macros (``fakeram7_2048x39``, 20.3 um by 166.6 um each, eight
for the ITCM and four for the DTCM) are placed by the flow's macro placer
(``rtl_macro_placer``) with that halo. They come in as extra LEF and Liberty
files, with the same Liberty view at both corners and no GDS of their own.

Constraints
-----------

The clock ``core_clk`` at ``clk_i`` has a period of 2.5 ns at both corners.
Setup is checked with 50 ps of clock uncertainty and hold with 20 ps. A hold
check compares one clock edge with itself, so jitter cancels, and after
clock tree synthesis the skew is in the propagated clock.

Every chip port but ``clk_i`` has a maximum and a minimum delay, counted from
the edge at ``clk_i``:

=====================================  ====================  =========
ports                                  maximum               minimum
=====================================  ====================  =========
every input but ``clk_i``              60 % of the period    5 %
every output                           60 % of the period    5 %
=====================================  ====================  =========

The AXI interconnect and the debug module run on ``clk_i``, so their side of
a chip port takes 1.5 ns and leaves us 1 ns, less the uncertainty. The 5 %
minimum stands for the fastest flop and wire on their side. The other side of
a chip port is off the chip, so the clock tree's insertion delay counts
against our outputs and against the hold of our inputs. Two maximum delays
add up to more than the period, so a path from a chip input straight to a
chip output cannot meet timing. The design has none.

The interrupt lines are asynchronous, and each passes through a two-flop
synchronizer in ``ams_top``. They still carry the chip budget, which bounds
the wire from the pin to the first flop. A false path on them left the whole
chip 172 ps slower out of synthesis (-201.1 ps against -29.3 ps on an older
commit), so they keep the budget.

The chip's ``rst_ni`` and ``core_rst_ni`` are asynchronous and reach only the
reset control, where ``rst_ni`` clears both flops of a reset synchronizer and
``core_rst_ni`` enters a two-flop synchronizer. No path from either is timed,
and that false path is the only timing exception. Every reset inside the chip
comes from a flop (a reset synchronizer, the hart reset flop of the reset
control or the checker hart's delay line) and is timed like data, recovery
and removal included, from placement on. The clear and preset arcs of the
flops stay untimed. Only the flops of the two harts and of the interrupt
synchronizers clear while the logic around them keeps running, and every path
from them into that logic passes ``ams_hart_isolate``, or the block inside the
TCM arbiters for the TCM requests. The isolation shows the hart's reset values
from the cycle before its reset asserts, and across the edge at which the
reset asserts the block is held high by a synchronizer flop that stays low, so
it carries no hazard. The checker hart's outputs reach only the lockstep
unit's checker-side compare register, which the checker hart's reset clears
with it, and the block of the compare sits behind that register
(*Delayed lockstep*, section *Resets*). Before placement the reset nets
are not buffered yet, so the floorplan step times data pins only
(``pnr/before_place.tcl``).
The floorplan's constraints, as written for the later steps, carry that
setting along, so ``pnr/after_floorplan.tcl`` turns the checks on again
before they are written.

Hart reset paths
----------------

The timer leaves the arcs from a flop's set or clear pin to its output
untimed unless ``sta_preset_clear_arcs_enabled`` is set, so a path from the
hart reset flop through the clear arc of a hart flop into logic that keeps
running through a core reset has no setup check. Such paths are blocked
instead of timed. Every hart output into that logic is blocked by
``hart_block`` from one cycle before the hart reset asserts (see *Core
reset* in the interface specification). The checker hart's outputs end at
its compare register, which its own reset clears, and the paths out of that
register's clear arcs are blocked by the flop that holds the block delayed as
that reset is.

``make reset-paths`` checks this on a synthesis of its own, in which the two
block nets keep their names. ``pnr/reset_paths.tcl`` turns the set and clear
arcs on, sets each block net to 1 by case analysis so that the blocking gates
hold constants, and searches for timing paths that start at a hart reset
flop, pass a set or clear arc and end outside both harts, at a register, a
macro pin or a chip output that the hart reset does not itself clear. Any such
path fails the check, and so does a missing block net, a missing hart reset
flop or a search that finds no path through a set or clear arc at all. The
report lists every path with its start, the flop whose arc it passes and its
end. Naming the block nets costs the timing estimate far more than the
chip's margin (the check's synthesis of the release RTL reports -287.5 ps,
against +80.3 ps from ``make synth``), so ``make synth`` and ``make pnr``
leave them unnamed and do not run the check.

=========================================================  ===========================================================
hart registers                                             block net
=========================================================  ===========================================================
``u_core``                                                 ``hart_block``
``gen_lockstep.u_checker_core`` and                        ``gen_lockstep.u_lockstep.u_out_line.checker_block_cmp_q``
``gen_lockstep.u_lockstep.u_out_line.checker_out_cmp_q``
=========================================================  ===========================================================

The constants propagate one gate at a time, so a blocking gate that
synthesis merges into deeper logic can leave a blocked path looking open,
while an open path is never taken for a blocked one. The count of such paths
depends on how synthesis falls. On the RTL of release 1.4.1 the check fails
with 681 paths, all from the main hart and none from the checker hart:

===========================================================================  =====
end                                                                          paths
===========================================================================  =====
pins of the TCM macros (DTCM 196, ITCM 8)                                    204
the lockstep unit's input line (``main_checker_in_d1_q``)                    171
the scrubbers (ITCM 92, DTCM 90)                                             182
the slave port's read (42) and write (78) channels and ``write_turn_q`` (1)  121
the TCMs' ``read_row_q`` (DTCM 1, ITCM 2)                                    3
all                                                                          681
===========================================================================  =====

Without the case analysis on ``checker_block_cmp_q`` the same netlist shows
10 paths through the clear arcs of ``checker_out_cmp_q`` into the compare's
flags, so the check does see that side. The 681 run from the hart's TCM
requests, which the TCM arbiters block (``fetch_valid`` and ``data_valid``
of ``ams_tcm_arb``), and whose payloads reach these ends only through muxes
selected by the hart's grants, which the block holds low. In the flat
netlist synthesis merges the arbiters' block into the grant and select
logic, where the constant does not reach the paths gate by gate, so the
check cannot show that they are blocked. *Known issues* in the README lists
this.

Equivalence
-----------

The routed netlist (``6_final.v``) is proved equal to the RTL by a chain of
three proofs, each with a wall budget of its own. A single check of the
routed netlist against the RTL of the whole chip gave no answer within
5,400 s (see *Results*), so the chain goes through a second netlist of the
same RTL in which the units stay modules.

====  ===========================  =========================  ===========================  ======================================
link  golden                       netlist                    registers                    wall budget
====  ===========================  =========================  ===========================  ======================================
1     RTL of each kept module      netlist with units kept    free, any power-up state     ``PNR_EQUIV_UNIT_WALL_S``, 1,800 s
                                                                                           for each module
2     netlist with units kept      flat netlist of synthesis  paired by name               ``PNR_EQUIV_FLAT_WALL_S``, 3,600 s
3     flat netlist of synthesis    routed netlist             paired by name               ``PNR_EQUIV_ROUTED_WALL_S``, 1,800 s
====  ===========================  =========================  ===========================  ======================================

The netlist with the units kept comes from a second synthesis of the chip,
with the same constraints and effort, in which ``ams_core`` and the units
``ams_fetch``, ``ams_backend``, ``ams_irq``, ``ams_pmp``, ``ams_fpu``,
``ams_itcm``, ``ams_dtcm``, ``ams_axi_slave``, ``ams_axi_master``,
``ams_reset_ctrl``, ``ams_slot_counter``, ``ams_lockstep`` and
``ams_lockstep_out_line`` keep the ports
of their RTL and nothing is optimized across them. It serves the proof alone
and is never laid out, since keeping the units costs far more than the
timing allows (see *Synthesis*). Both harts share one ``ams_core`` module,
while ``ams_pmp`` comes out in thirteen variants because its copies were
built apart.

Link 1 proves every module of that netlist against the RTL of its own
module, with every other kept module as a black box on both sides, so the top
and ``ams_core`` are proved as the logic and wiring between their units, with
the boxes compared at their pins. Each variant is proved on its own, and in
the module above it the variant is then taken as its base module. The reset
control clears some flops from its own synchronizer, so it is compared
register by register instead, and every clear must come from an input or a
synchronizer. The lockstep unit's output line is kept apart from the rest of
the unit for the same reason. Its checker-side register is cleared by the
checker hart's reset, which the unit's input line makes in a flop that also
takes the core reset, so inside the unit that clear comes from neither an
input nor a synchronizer. Kept on its own, the output line takes that reset
at an input, as the checker hart does.

Both syntheses keep every register that is constant or equal to another, so
the two netlists hold the same registers under the same names, and link 2
pairs them one to one. The flat netlist lacks only registers that nothing
in the chip reads, which the other keeps where they reach a unit's output
port. The back end's ``cycle_q``, for example, feeds the hart's commit trace,
which reaches no chip output. Before the check runs, the registers of both
netlists are matched by their RTL bit names, and those found in one netlist
alone are listed in ``build/pnr/equiv_flat_registers.txt`` with their fate
in the record of the flat synthesis. Without that setting the flat synthesis
merged 283 registers and held 530 at zero, some of them across unit ports
and a few pairs the other way round from the kept netlist, and link 2 with
registers free, from both resets, found no relation between the registers
within 2,144 s. Link 3 pairs every register by name as well, because the
layout adds buffers, resizes cells and remaps some logic but keeps every
register under its name.

Links 2 and 3 hold from any state. Link 1 shows that whatever state a
module's netlist powers up in, it acts as its RTL from some state. Together
they prove that the routed chip, from any power-up state, acts as the RTL from
some state, and so after a reset it acts as the RTL after that reset. We
name no reset to any link. The RTL holds unknown values (a constant ``'x`` or an index past the end of an array), and the
check lets each of them stand for any value. Only a proof passes. A
difference, no answer within the budget or a refused input in any link fails
``make pnr``.

Gate-level runs
---------------

The gate-level run takes the routed netlist, starts every flop and macro word
at an unknown value, loads a program through the AXI slave port while the
hart is held in reset, releases the hart and reads ``tohost`` back through the
same port. The kit's cell models run with their timing left out. Every
control output (the valid and ready signals of both ports, the debug status,
``sleep_o`` and ``ecc_uncorrectable_o``) must be known in every cycle from the
second cycle of reset on, and ``lockstep_error_o`` must be known and low in
every one of those cycles. The netlist holds both harts and the lockstep
unit.

``make pnr`` makes this run once for each of the three programs of
``PNR_GATE_PROGRAMS``: ``muldiv.S``, the float program ``fpu_csr.S`` and the
stacking program ``stack_frame_pmp.S``. The run judges a program only by the
code that it writes to ``tohost``, and every program must therefore check its
own results. ``fpu_csr.S`` checks the reset values and field widths of
``fflags``, ``frm`` and ``fcsr``, the flags that float instructions raise and
accrue, and the float instructions and CSRs in U-mode. ``fpu_arith.S`` was not
chosen, because it checks no result of its own (the top-level testbench
compares every result with the model) and runs for 26,584 cycles.
``stack_frame_pmp.S`` runs a stacked ``mret`` whose read of DW4 a locked PMP
entry refuses. It checks the load access fault and its ``mtval``, the
registers of DW1 to DW3 restored and those of DW4 on left alone, ``x2`` still
at the frame and ``fcsr`` not restored.

To see that the check can fail, a copy of the testbench once forced
``lockstep_error_o`` to x for three cycles and to 1 for three more (commit
451ac43), and that run reported each of the six cycles and failed.

Running it
----------

``make pnr`` synthesizes the chip twice (flat, and with the units kept),
places and routes the flat netlist, proves the routed netlist equal to the
RTL by the chain of three links, runs the gate-level programs on the routed
netlist, and prints the figures. It fails when a report or one of its
sections is missing, when a line of it does not parse, or when the layout
misses one of these: every net routed, no DRC violation left by the router,
setup and hold slack of zero or more at both corners, a proof from every
link of the chain, and a pass of every gate-level run. ``PNR_CORES`` sets
the cores (3 by default). Outputs go to ``build/pnr``, and the flow's reports to ``build/pnr/flow/reports``. Cells
are counted in the finished layout without fillers, taps and antenna diodes.
Hold buffers are the cells that hold repair names ``hold1``, ``hold2`` and so
on.

Results
-------

The figures below come from ``make pnr`` on the RTL of release 1.4.1, with
both syntheses keeping constant and equal registers. The column *1.3* gives
the layout of release 1.3 from the same flow. Slack is in picoseconds at
2.5 ns and includes the recovery and removal checks of the reset pins.

==============================  ================  ================
figure                          release 1.4.1     1.3
==============================  ================  ================
WC setup slack                            +52.5            -65.2
BC setup slack                           +469.6           +475.7
WC hold slack                             +45.5            +51.9
BC hold slack                             +14.4            +16.6
die (um)                          421.9 x 421.9    423.9 x 423.9
core (um2)                              174,510          176,138
utilization                              41.6 %           41.4 %
standard cells                          232,827          237,779
standard cell area (um2)                 31,905           32,363
hold buffers                             18,778           15,078
macros                           12, 40,644 um2   12, 40,644 um2
nets routed, unrouted                236,435, 0       241,194, 0
router DRC violations                         0                0
wall time of the layout (s)                 572            1,301
==============================  ================  ================

Every link of the chain ended in a proof. The times are those of ``make
pnr``, which runs the links one after another with 3 threads each, on a
machine that other jobs shared.

====  =========================================================  ===========
link  result                                                     wall time
====  =========================================================  ===========
1     27 modules proved (the top, ``ams_core``, thirteen units    275 s
      and twelve more variants of ``ams_pmp``)
2     proved, 30,762 registers and the 12 macros paired by        265 s
      name; the netlist with the units kept has 134 more
      registers, every one of them listed as unused in the
      record of the flat synthesis, and nothing compared
      reads them
3     proved, all 30,762 registers and the 12 macros paired       23 s
      by name
====  =========================================================  ===========

The gate-level runs pass on this layout, with no unknown control output and
``lockstep_error_o`` low: ``muldiv.S`` writes ``tohost`` in cycle 7959,
``fpu_csr.S`` in cycle 8503 and ``stack_frame_pmp.S`` in cycle 7747, the
same cycles as on release 1.3.

The tightest path at the slow corner runs from the slave port's write queue
(``queue_q`` of the write channel) to the chip output ``sleep_o``
(+52.5 ps). Chip outputs must be valid 1.5 ns before the clock at the chip
pin, while the clock reaches the launching flop about 400 ps after the pin,
so such a path has about 550 ps for the flop and its logic.

The same flow on the RTL of release 1.2 met at both corners. Synthesis then
used the constraints of release 1.2, which give the whole chip the same
clock, uncertainty and port delays, and the layout and the gate-level runs
the flow of commit 04a38c9.

==============================  ================================================
figure (release 1.2 RTL)        value
==============================  ================================================
setup slack                     +89.5 (WC), +475.1 (BC)
hold slack                      +45.0 (WC), +16.2 (BC)
die                             417.5 um by 417.5 um, utilization 41.5 %
standard cells                  222,137 with 30,287 um2, 18,660 of them hold
                                buffers
nets                            225,633 routed, none unrouted, no DRC violation
wall time of the layout         2,408 s (netlist to GDS, 3 cores)
equivalence with the RTL        no answer within the budget of 5,400 s
equivalence with synthesis      proved, register by register, in 124 s
==============================  ================================================

On release 1.2 the check of the routed netlist against the RTL, with both
resets named, ran for its whole budget of 5,400 s and gave no answer, so
``make pnr`` failed on it. The same check of the netlist of synthesis, with
the hints of synthesis, made by hand, was stopped without an answer after 4,622 s. Run with both
designs after the reset instead, the check of the routed netlist found no
partner for 2,410 registers and had no answer after 5,389 s either. The
routed netlist is proved equal to the netlist of synthesis, so what is
missing was a proof that synthesis kept the logic of the RTL. The chain
described under *Equivalence* gives that proof.

On release 1.2 the worst setup path at both corners ended at the chip pin
``sleep_o``. It starts at a flop of the slave port's write channel, whose
state reaches the back end's wait for ``wfi`` through the slave refetch, and
it has +89.5 ps at the slow corner. The clock reaches that flop 417.7 ps after
the edge at ``clk_i``, and the chip pin's budget counts from that edge, so the
tree's insertion delay is part of the path. The next paths end at
``m_axi_wdata_o``, with +117.7 ps. The worst hold path at the fast corner is
between the two flops of an interrupt synchronizer (+16.2 ps), where the first
flop drives the second alone.

Hold repair added 18,660 buffers. The chip inputs have a minimum delay of 5 %
of the period from the edge at ``clk_i``, while the flops behind them see the
clock over 400 ps later, so the paths from the inputs need padding. A third
of the hold buffers (6,220) sit on wires that reach a chip input through
buffers alone, most of them behind ``irq_i``, ``s_axi_wdata_i``,
``dbg_reg_wdata_i``, ``hart_id_i`` and ``boot_addr_i``.

The paths that missed in the unit layouts of release 1.2 are these in the
chip, with their worst setup slack at the slow corner:

==========================================  =========  ========================================
path end                                    WC setup   worst start
==========================================  =========  ========================================
fetch queue's ``entry_q``                      +252.3  ``head_ptr_q`` of the same queue
back end's ``mem_held_word_q``                 +338.7  fetch's ``if1_addr_q``
ITCM macro address (``addr_in``)               +322.1  the BTIC's ``fill_head_q``
==========================================  =========  ========================================

``make pnr`` writes these to ``named_paths.rpt`` among the flow's reports and
prints them in its summary. None of them needed a change of the RTL.

Earlier layouts
---------------

Up to release 1.2 the chip was laid out as twelve units (fetch, back end,
interrupt controller, PMP check, ITCM, DTCM, slave and master ports, reset
control, slot counter, lockstep unit and FPU), each under port budgets that
were read off the whole chip and added up to one cycle. Eight of the twelve
missed setup after four attempts on those budgets, by up to 131.4 ps in the
fetch unit (``id_issue_cnt_i`` into the queue's ``entry_q``), while the whole
chip met 2.5 ns in synthesis by 129.1 ps. Most misses were short paths
straight through a unit, where a budget taken from the chip's netlist left
nothing for the port buffers of a unit's own layout. Those paths are whole in
one layout, so the budgets, their script and their checks were taken out of
the project.

A layout of the one-hart chip in one piece (115,839 cells and the twelve
macros) had met setup by 76.9 ps at the slow corner, but its equivalence
check was stopped after 12 minutes without an answer.
