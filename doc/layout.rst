Layout
======

Amidships-MCU is placed and routed on ASAP7 with the OpenROAD flow scripts,
from the netlist that synthesis writes. Synthesis gives 180,581 cells for the
whole chip with the checker hart and the FPU (90,284 with one hart and no
FPU on an older commit), which is far past the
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
``ams_fpu``            FPU: the three-stage fused multiply-add path, the   none
                       conversions and compares, the divide and square
                       root unit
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

The FPU sits in ``ams_core`` beside the back end (``u_fpu``) and is laid out
as a unit of its own. Its enable is the inverted freeze of ``ams_core``.

The checker hart (``u_checker_core``) is a second ``ams_core`` and has no
layouts of its own. It reuses the layouts of the fetch unit, the back end,
the FPU, the interrupt controller and the PMP check, whose port budgets are
set for the places of both harts (see below). The lockstep unit is laid out as a unit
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

Paths through a unit
~~~~~~~~~~~~~~~~~~~~

A path that enters a unit and leaves it again with no flop of the unit
between is checked against two due times, one at its input and one at its
output. Each comes from the worst path through its own port bit, and for a
port that several paths share these are often different paths. The room
left between them can then be less than the path through the unit ever
needs, or less than nothing, and no layout of the unit meets it. The back
end's ``irq_csr_hit_i`` is due at 750.3 ps and its ``slot_hold_o`` at
645.1 ps, for example, 105.2 ps before the input.

Such a path therefore gets a window of its own, taken from one path of the
whole chip, the worst one through both port bits. That path reaches the
input at a, spends the delay d of the unit alone between the two ports, and
has the slack s = r - a - d to the required time r at the output. The rule
of the due times puts the input at the time that it gives for a and the
output at the time that it gives for a + d, both on this one path, and the
window is the difference, d (1 + T / (T - s)) / 2. A unit with several
places takes the narrowest window of any place. ``make pnr-budgets`` writes
the windows into ``syn/unit_budgets.sdc`` next to the due times, and
``syn/ams_top.sdc`` turns each into a maximum delay from that input to that
output. The delay includes both port delays, so exactly the window is left
between the ports. These maximum delays are timing exceptions, each with the
reason above, and ``syn/ams_top.sdc`` says so beside them.

The window is timed on a virtual clock of its own (``window_clk``), which
carries the same port delays on the two ports, while the path on
``core_clk`` is cut between them and every other path keeps ``core_clk``.
Our first layouts with windows put the maximum delay on ``core_clk``. There
the input delay counts from the reference flop's clock, so after the clock
tree its arrival carries the flop's insertion delay, but the router adds no
clock latency to the required time of a maximum delay, with or without
``-ignore_clock_latency``. Each window then lost the whole insertion delay
(156.8 ps in the back end at the slow corner), and since that delay differs
between the corners no fixed figure can make up for it. The virtual clock
has no latency at either corner.

For the back end's ``irq_csr_hit_i`` to ``slot_hold_o``, the worst path of
the chip starts at the main hart's debug state flop, passes the interrupt
controller's ``csr_addr_i`` to ``csr_hit_o``, reaches ``irq_csr_hit_i`` at
524.9 ps, leaves through ``slot_hold_o`` into the slot counter and ends at
``sleep_o``. The back end alone takes d = 8.8 ps between the two ports (one
AOI21 gate), and the path has s = 261.4 ps at the output. The window is
8.8 (1 + 2,450 / 2,188.6) / 2 = 9.3 ps. These figures are those of the
budgets of commit 683194b. In the budgets of the results below the window
is 9.2 ps, ``irq_csr_hit_i`` is due at 592.2 ps and ``slot_hold_o`` at
477.7 ps, so the back end's layout sees the maximum delay
9.2 + 592.2 + 1,972.3 = 2,573.7 ps from ``irq_csr_hit_i`` to
``slot_hold_o``, where 592.2 ps is the input delay and 1,972.3 ps the output
delay of the two ports.

A window is written only where it is wider than the two port delays leave,
since elsewhere the port delays already allow the path more. The windows
of the budgets of the results below are these:

====================  =======  ====================================================
unit                  windows  paths
====================  =======  ====================================================
``ams_backend``            16  ``irq_csr_hit_i`` and ``irq_chain_i`` to
                               ``slot_hold_o``, ``freeze_i`` to ``irq_take_o``,
                               ``irq_csr_rdata_i`` to ``btic_csr_wdata_o``,
                               ``fpu_result_wb_i`` to ``regfile_wdata_o``
                               (12 bits)
``ams_irq``                11  ``csr_addr_i[1]`` to ``csr_addr_i[11]`` to
                               ``csr_hit_o``
``ams_pmp``                10  ten bits of ``cfg_i`` to ``allow_o``
``ams_itcm``                3  ``data_req_i[86]`` to ``data_gnt_o`` and
                               ``slave_gnt_o``, ``fetch_req_i[26]`` to
                               ``slave_gnt_o``
``ams_dtcm``               17  ``data_req_i`` to ``snoop_o``
``ams_axi_slave``           2  ``itcm_gnt_i`` to ``itcm_write_done_o``, ``slot_i``
                               to ``itcm_req_o[86]``
====================  =======  ====================================================

The fetch unit, the master port, the reset control, the slot counter, the
lockstep unit and the FPU have none. The 59 windows, with the cuts that move
them to ``window_clk``, are every timing exception of the layouts apart from
the false path on the chip's resets.

Due times that follow the pieces in front
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window can let a path leave a unit later than that output's due time, and
a unit output that is a chip pin has 950 ps inside the chip whatever its
due time. A unit that reads such an output must then
take it later than its own due time says. The budget script therefore finds
the latest time by which the pieces in front of each unit input may bring a
path there, and moves the input's due time to it where that is later. With
the budgets below, 1,447 input due times moved. An output of a unit that is
a chip pin and reaches another chip pin through a gate of the top (the back
end's ``dbg_halted_o``, inverted to ``dbg_running_o``) is made due early
enough to leave that gate its delay, 905.3 ps instead of 950 ps. The script
repeats this with the new times until nothing moves.

Path sums
~~~~~~~~~

The budget script checks the budgets against every timed path of the whole
chip's netlist. A path is cut at the unit ports into pieces, and each piece
has the time that its layout gets: from the edge to an output (the output's
due time), from an input to the edge of the next cycle (T less the input's
due time), and from an input to an output (the window, or else the
difference of the two due times). A gate of the top between two units
counts with its delay in the whole chip's netlist, a chip input with its
1,500 ps outside, and a path that ends at a chip pin or a flop of the top
with the time that its check takes. The sum of every path must be at most
T = 2,450 ps. The script walks back from every end of a path (7,126 of them)
and keeps, at each unit port, the largest sum of the paths that reach it for
each sequence of unit places that they cross, so every path is covered
without listing them one by one. It fails and names the path when a sum is
larger, and it prints the worst sum. For the budgets below the worst sum is
2,450.0 ps, over 950 sequences of unit places, on the checker hart's FPU
``result_wb_o[15]`` through the back end's ``fpu_result_wb_i[15]`` and
``regfile_wdata_o[15]`` into the lockstep unit's ``checker_out_i[680]``.

Paths through three or more units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The budget script also lists every sequence of three or more units that a
path of the whole chip crosses in one cycle, in ``syn/unit_chains.txt``,
with the worst sum of budgets of each and the unit ports of that path. On
the netlist of the budgets below there are 652 such sequences, which cross
three to eight units. The back end to the interrupt controller, back into
the back end and on to the slot counter is one of them. They are made of a
small number of crossings, the input to output paths of a unit with no flop
between, and a flop on such a crossing is what would split them. The table
gives every crossing that the list holds and the figure that a flop at one
of its two ports would move. The figures are those of the timing page
(``doc/timing.rst``) unless the table names the interface page. The checker
hart's units have the same crossings. The FPU has none, since every path
through it passes a flop, but 24 sequences start or end at its ports.

====================  ===============================================  ==============================================
unit                  crossing                                         figure that a flop there would move
====================  ===============================================  ==============================================
``ams_slot_counter``  ``hold_i``, ``itcm_write_pending_i`` and         the slot cycles (the count of 15 in slot mode,
                      ``slot_mode_i`` to ``slot_o``                    a waiting ITCM write in strict mode) and the
                                                                       interrupt entry with a slot in cycle 0 or 1
``ams_backend``       ``freeze_i`` to the TCM requests, ECC outputs,   the frozen cycles: nothing issues, moves or
                      ``periph_ack_o``, ``sleep_o``, the take,         commits in a frozen or slot cycle
                      chain and exception outputs to the interrupt
                      controller, the FPU's iteration start and
                      abort, ``fetch_issue_cnt_o`` and
                      ``ecc_uncorrectable_o``
``ams_backend``       ``periph_rsp_i`` to ``periph_stall_o``,          the peripheral access, which is frozen from
                      ``periph_ack_o``, ``slot_hold_o``, the TCM       ``w`` to ``r`` and commits in ``r+1``
                      requests, the interrupt outputs, the BTIC
                      commit, ``regfile_wdata_o`` and the FPU's
                      iteration operands
``ams_backend``       ``irq_req_i``, ``irq_csr_hit_i`` and             the interrupt entry of 10 cycles, with one
                      ``irq_chain_i`` to ``slot_hold_o``;              more only for a slot in cycle 0 or 1, and the
                      ``irq_csr_hit_i`` and ``irq_wake_i`` to the      wake from ``wfi``
                      TCM requests and the FPU's iteration start
``ams_backend``       CSR read data (``irq_csr_rdata_i``,              the use latency of 2 of a CSR read, and the
                      ``btic_csr_rdata_i``, ``slot_count_i``, the      WB redirect of a CSR write
                      TCM capture counts) to ``regfile_wdata_o`` and
                      the CSR write data
``ams_backend``       TCM read data to the TCM requests and ECC        the load use latency of 1 and the freezes of
                      outputs; ``fetch_instr_i`` to                    ITCM accesses; issue in ID in the cycle that
                      ``fetch_issue_cnt_o``                            the instruction is offered
``ams_backend``       ``fpu_result_wb_i`` to ``regfile_wdata_o``       a float instruction commits in ``c+3`` with
                                                                       its result, use latency 2
``ams_backend``       ``fpu_iter_done_i`` to ``fpu_iter_abort_o``      ``fdiv.s`` and ``fsqrt.s`` commit in ``p+18``,
                                                                       and a trap abandons a running one
``ams_backend``       ``vector_fault_i`` to ``ecc_uncorrectable_o``    the interrupt entry of 10 cycles through a
                                                                       vector read from ITCM
``ams_fetch``         ``freeze_i`` to ``itcm_req_o`` and the ECC       the frozen cycles
                      outputs
``ams_fetch``         ``redirect_i`` to ``itcm_req_o``                 the redirect costs ``K`` of the release rule
``ams_fetch``         ``trap_vector_i`` to ``vector_target_o``         the interrupt entry of 10 cycles
``ams_fetch``         ``btic_check_word_fault_i`` to ``id_instr_o``    a BTIC hit costs K = 0, with the words it
                                                                       supplies offered together with their PMP
                                                                       check in the next cycle
``ams_fetch``         ``btic_csr_index_i`` to ``btic_csr_rdata_o``     the use latency of 2 of a CSR read
``ams_pmp``           ``addr_i`` and ``check_addr_i`` to ``allow_o``   the same BTIC hit, through the fetch unit
``ams_irq``           ``csr_addr_i`` and ``irq_i`` to ``csr_hit_o``    the use latency of 2 of a CSR read, the WB
                      and ``csr_rdata_o``                              redirect of a controller CSR write
``ams_itcm``,         requests, ``slot_i`` and ``hart_block_i`` to     the load use latency of 1, the freezes of ITCM
``ams_dtcm``          the grants and ``snoop_o``                       accesses and the slave write in slot ``s``
``ams_itcm``,         ``data_ecc_i`` and ``slave_ecc_i`` to            the value of ``mhpmcounter5`` read in a given
``ams_dtcm``          ``corrected_o``                                  cycle (see below)
``ams_axi_slave``     ``itcm_gnt_i``, ``dtcm_gnt_i`` and ``slot_i``    the BTIC flush in ``s`` and the refetch with
                      to ``itcm_write_done_o`` and the TCM requests    K = 3 anchored at ``s``
``ams_axi_master``    ``hart_block_i`` to ``rsp_o``                    the peripheral access's commit in ``r+1``, and
                                                                       on the interface page the cycle from which a
                                                                       core reset blocks the master port (see below)
====================  ===============================================  ==============================================

No flop has been added, and every one of these paths stays as it is, since
each flop would move a figure. The last two crossings of the table need a
word more.

A corrected error is found in the cycle that the data returns, ``corrected_o``
carries it to the sum in ``ams_top`` and the back end counts it in
``mhpmcounter5`` at the end of that cycle. The timing page says that the
event counters count their events in the cycles before the WB cycle ``w`` of
the CSR read, so a read in ``w`` sees an error of cycle ``w-1``. A flop at
``corrected_o`` or at the back end's ``ecc_corrected_i`` would count it a
cycle later, and that read would see one error less. Errors that fetch and
the slave port find come in any cycle, frozen ones included, so such a read
is ordinary. A flop at ``data_ecc_i`` or ``slave_ecc_i`` delays the count in the
same way and also the capture and the scrub. The path therefore stays.

The master port's ``hart_block_i`` comes from the reset control, which blocks
the hart's requests from the edge at which the synchronized core reset is
asserted and resets the hart one cycle later (the interface page's *Core
reset*, edges 2 and 3 of its example). In that blocked cycle the hart still
runs, and the port holds a waiting response back (``rsp_o.valid`` is low) and
starts no new access. A flop at ``hart_block_i`` would let the port see the
block a cycle late. A response taken in the cycle before would then reach
the hart, and that access would commit in the blocked cycle, and an access
presented in the blocked cycle would go out on the bus. Both break the core
reset rule of the interface page. A flop at ``rsp_o`` instead delays every
response, so a peripheral access would commit in ``r+2`` and cost one cycle
more. Registering the block a cycle early in the reset control is not
possible either, because it would need the first flop of the core reset's
synchronizer, which may be metastable, or a third synchronizer flop, which
moves the hart's start by a cycle. The path stays.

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
not changed. Chip ports still count from ``clk_i``, since their other side is
off the chip.

The reference flops and the clock arrival at them in the layouts of commit
cbf41fe are these. The two figures of a corner are the early and the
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
same false path. Apart from the windows of paths through a unit (see above),
this is the only timing exception. A unit's ``rst_ni`` comes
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
macro word at an unknown value, loads a program through the AXI slave port
while the hart is held in reset, releases the hart and reads ``tohost`` back
through the same port. Every control output (the valid and ready signals of
both ports, the debug status, ``sleep_o`` and ``ecc_uncorrectable_o``) must be
known in every cycle from the second cycle of reset on, and
``lockstep_error_o`` must be known and low in every one of those cycles. The
run is made with ``LOCKSTEP`` at 1, the default, so the netlist holds both
harts and the lockstep unit.

``make pnr`` makes this run once for each program of ``PNR_GATE_PROGRAMS``,
each from reset and from unknown state, and fails unless every run passes.
The two programs are ``muldiv.S`` and the float program ``fpu_csr.S``. The
gate-level run judges a program only by the code that it writes to
``tohost``, so the float program must check its own results. ``fpu_csr.S``
checks the reset values and field widths of ``fflags``, ``frm`` and
``fcsr``, the flags that float instructions raise and accrue, and the float
instructions and CSRs in U-mode, and it takes 648 cycles in the top-level
testbench. ``fpu_arith.S`` was not chosen, because it checks no result of
its own (the top-level testbench compares every result with the model) and
runs for 26,584 cycles.

Results
-------

The figures below were measured by ``make pnr`` on commit bfbf445, with the
twelve units synthesized at high effort, the port budgets of that commit
and the windows of paths through a unit on their own virtual clock. That
commit holds the FPU, the back end's late select of a snoop into its held
store word, and the fetch queue's three whole next states. Slack is in
picoseconds, at 2.5 ns, and includes the recovery and removal checks of the
reset pins. Cells are standard cells after layout (tie cells and the buffers
of timing repair included, fillers and taps left out), with their area. Hold
buffers are counted in the finished layout by their names (``hold1``,
``hold2`` and so on).

====================  ======  ============  ========  ======  ======  ========  ===  ===========
unit                   cells  hold buffers  area um2  macros    nets  unrouted  DRC  equivalence
====================  ======  ============  ========  ======  ======  ========  ===  ===========
``ams_fetch``         35,890            27     5,007       0  36,380         0    0       proved
``ams_backend``       39,875           760     5,389       0  41,736         0    0       proved
``ams_irq``            4,061             5       568       0   4,182         0    0       proved
``ams_pmp``            3,036             0       325       0   3,679         0    0       proved
``ams_itcm``           2,446             0       274       8   3,288         0    0       proved
``ams_dtcm``           1,809             0       210       4   2,306         0    0       proved
``ams_axi_slave``      5,484            52       735       0   6,043         0    0       proved
``ams_axi_master``       796             0        97       0     912         0    0       proved
``ams_reset_ctrl``        23             4       3.0       0      26         0    0       proved
``ams_slot_counter``      32             1       4.0       0      37         0    0       proved
``ams_lockstep``      16,472         2,149     2,217       0  18,625         0    0       proved
``ams_fpu``            7,709            10       938       0   8,285         0    0       proved
====================  ======  ============  ========  ======  ======  ========  ===  ===========

The twelve layouts hold 117,633 standard cells with 15,767 um2. The slack of
each unit is below, with the setup slack of the layouts of commits 683194b
(before the FPU) and 537f0d9 (with the FPU and a form of the fetch queue
that was taken back, see *Whole chip*) in the last four columns.

====================  ========  =======  ========  =======  =======  =======  =======  =======
unit                  WC setup  WC hold  BC setup  BC hold  WC       BC       WC       BC
                                                            683194b  683194b  537f0d9  537f0d9
====================  ========  =======  ========  =======  =======  =======  =======  =======
``ams_fetch``           -131.4    +64.9     +97.4    +20.0   -147.2   +110.3    -95.1     +5.8
``ams_backend``         -127.3    +66.5     -43.3    +19.6   -133.1    -30.6    -95.8    -29.7
``ams_irq``              -79.7    +76.0     -15.1    +21.8    +91.2   +158.1    -37.7    +27.5
``ams_pmp``              -10.3   +258.8    +101.0   +179.7    +46.7   +141.5    +75.0   +175.4
``ams_itcm``             -95.1    +67.6     +35.3    +20.8    -36.7    +17.3    -63.3     +4.6
``ams_dtcm``             -51.2    +69.1     +12.3    +21.6   -131.5    +12.0    -75.7    -12.0
``ams_axi_slave``        -35.2    +41.8      +0.7    +20.9    +20.9    +57.2     -9.5    +26.4
``ams_axi_master``        +3.1    +56.1     +35.1    +24.9    +44.8    +79.9    -23.7     +7.7
``ams_reset_ctrl``       +12.8    +74.4    +101.0    +23.9   +113.1   +201.2    +55.5   +143.7
``ams_slot_counter``     -12.1    +73.2     +23.7    +20.4     -4.8    +31.3     +4.0    +38.0
``ams_lockstep``         +40.0    +62.4     +63.0    +16.8    +59.7    +81.0    +38.0    +58.1
``ams_fpu``             +194.1    +67.9    +308.9    +20.3        -        -   +173.1   +288.3
====================  ========  =======  ========  =======  =======  =======  =======  =======

Every net of every unit is routed, the router leaves no DRC violation, and
every routed netlist is proved equal to its RTL. Hold is met in every unit
at both corners. Four units meet setup at both corners: the FPU, the master
port, the reset control and the lockstep unit. The fetch unit, the PMP
check, the ITCM, the DTCM, the slave port and the slot counter miss it at
the slow corner only, and the back end and the interrupt controller at both.
The figures of a unit move by tens of picoseconds from one set of budgets to
the next, because every change of the RTL or of the budget rule moves the
due times of its ports.

The FPU has 7,709 cells and meets setup by 194.1 ps at the slow corner and
by 308.9 ps at the fast corner. Its ports carry no window, since every path
through it passes a flop.

The back end's late snoop select shortened the path it was made for. The
ITCM snoop into ``mem_held_word_q`` is no longer the back end's worst path,
and the DTCM snoop is, at -127.3 ps. The fetch unit's ``id_issue_cnt_i``
into the queue's ``entry_q`` is again its worst path at -131.4 ps, since the
queue went back to its three whole next states.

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
needs no hold buffer at all, and the lockstep unit needs 2,189.
``HOLD_SLACK_MARGIN`` and the hold uncertainty are unchanged, and no variable
of the flow scripts had to be changed.

Open misses
~~~~~~~~~~~

Each miss of commit bfbf445 is listed below with its worst path. Most of them
are short paths straight through a unit, and the rest enter a unit late and
end at a flop.

====================  ========  ======  ================================================================
unit                  check      slack  worst path
====================  ========  ======  ================================================================
``ams_fetch``         WC setup  -131.4  ``id_issue_cnt_i[0]`` into the queue's ``entry_q``
``ams_backend``       WC setup  -127.3  ``dtcm_snoop_i[78]`` into ``mem_held_word_q``
``ams_backend``       BC setup   -43.3  ``irq_csr_hit_i`` to ``slot_hold_o``, window of its own
``ams_itcm``          WC setup   -95.1  ``fetch_req_i[24]`` to the address of a macro
``ams_irq``           WC setup   -79.7  ``csr_addr_i[11]`` to ``csr_hit_o``, window of its own
``ams_irq``           BC setup   -15.1  the same path
``ams_dtcm``          WC setup   -51.2  ``data_req_i[8]`` to ``snoop_o[8]``
``ams_axi_slave``     WC setup   -35.2  ``itcm_gnt_i`` to ``itcm_write_done_o``, window of its own
``ams_slot_counter``  WC setup   -12.1  ``hold_i`` to ``slot_o``
``ams_pmp``           WC setup   -10.3  ``cfg_i[41]`` to ``allow_o``
====================  ========  ======  ================================================================

The paragraphs below were written for the layouts of commit 537f0d9, whose
misses were of the same kinds.

A path through a unit gets from the budgets either its window or the room
that the due times of its two ports leave, and both are close to its delay
in the chip's netlist. The layout adds a buffer at each port and pays the
spread of the reference flop's clock, which that netlist does not hold. The
master port's ``hart_block_i`` is due at 216.0 ps and its ``rsp_o[33]`` at
254.4 ps, for example, which leaves 38.4 ps. The layout spends 20.4 ps in the
input buffer, 13.2 ps in the NOR2 gate and 23.0 ps in the output buffer, and
5.5 ps go to the clock spread. The other paths through a unit in the table
miss for the same reason, by more where the logic between the ports is
longer.

The back end's ``irq_csr_hit_i`` to ``sleep_o`` is different. ``sleep_o`` is
a chip pin, timed from ``clk_i`` with 950 ps inside the chip, while
``irq_csr_hit_i`` counts from the reference flop's clock, 185.5 ps later at
the slow corner. The path of 140.8 ps from the input buffer to the output
buffer therefore has 45 ps. In the chip the flop that starts this path sees
the clock that late too, so the miss is real for the chip pin and no budget
can hide it. ``slot_used_i`` is formed in ``ams_top`` from the slot and both
slave grants and is due at 2,121.1 ps, in front of the 64-bit increment of
``mhpmcounter6``.

One more attempt was made in the budget script. A path through a unit got
a window of at least its delay plus an allowance of 60 ps for the two port
buffers and the clock spread, as far as half of its path's slack allowed, so
that the pieces on either side kept the other half. The path-sum check
refused it: the worst sum came to 2,514.5 ps, on the reset control's
``hart_block_o`` through the master port's ``rsp_o`` and the back end's
``periph_stall_o``, ``freeze_i`` and ``sleep_o`` to the chip pin. With a
quarter of the slack instead of a half it still came to 2,489.9 ps on the
same path. Several windows lie on such a path, each took its share of the
same slack, and a chip pin at the end cannot be made due later, so no input
due time could take up the difference. Both runs were refused by the check,
the script was left as it was, and nothing was laid out with them. A rule
that gives such allowances must first find the worst sum through each
window and share what is left among the windows of that path.

No change of the RTL was made for these misses. The paths through a unit
are short already (one to four gates), and each crossing that a flop would
split moves a figure of the timing page (see *Paths through three or more
units*).

Whole chip
~~~~~~~~~~

Every synthesis of the layout flow runs at the synthesis tool's high
effort: the whole chip of ``make synth``, each unit and the netlist of the
gate-level run in ``make pnr``, and the chip with the units kept in
``make pnr-budgets``. The units and the gate-level netlist were synthesized
at medium effort up to commit cbf41fe.

``make synth`` on commit bfbf445, with the FPU in both harts, gives 190,107
cells and an area of 68,008 um2, and meets 2.5 ns by 129.1 ps at the slow
corner. The gate-level netlist of ``make pnr`` on the same commit, made by
the same script on 3 threads, meets it by 129.1 ps too.

On commit 537f0d9 the fetch queue had a form in which the issue count picked
only each entry's source and mask. The fetch unit synthesized alone under
its budgets was 62 ps faster on the path from ``id_issue_cnt_i``, but the
whole chip missed 2.5 ns by 503.3 ps (180,581 cells), on the main hart's path
from the queue's ``head_ptr_q`` through the instructions the queue offers,
the back end's issue logic and the issue count back into the queue's
``entry_q``. The same design with only that change taken back met by
129.1 ps, so the queue went back to building its three whole next states and
picking one with the issue count. The chip with the units kept, which the
budgets are read from, misses by 635.5 ps in report_checks on commit
bfbf445, as it missed before the FPU (by 528.9 ps), because
nothing is optimized across the unit boundaries there.

Both gate-level runs of the netlist of commit bfbf445 pass. ``muldiv.S``
writes 1 to ``tohost`` in cycle 7959 and ``fpu_csr.S`` in cycle 8503, no
control output is ever unknown, and ``lockstep_error_o`` is 0 in every cycle
from the second cycle of reset on. These runs take no account of delays. To
see that the check can fail, a copy of the testbench once forced
``lockstep_error_o`` to x for cycles 7000 to 7002 and to 1 for cycles 7003 to
7005 (commit 451ac43). That run reported each of the six cycles and failed.

Earlier figures of the whole chip were these. With one hart (commit
3865156, medium effort, before the lockstep unit was wired in) it had 90,284
cells, an area of 53,181 um2 and 198.7 ps to spare. With both harts and the
lockstep unit at medium effort it met 2.5 ns by 88.4 ps on commit 451ac43
(180,074 cells), and missed it by 61.6 ps on commit cbf41fe (173,813 cells)
in the checker hart's divider, while the same path in the main hart met.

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
