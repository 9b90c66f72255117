Formal proofs
=============

We prove a few properties of the design with SymbiYosys at small sizes, where
simulation finds bugs least easily: exclusive ownership of the TCMs, program
order through the fetch unit, freshness of the BTIC after a flush and the
latency of an interrupt request, in the controller and in the whole hart.
Every property exists twice. The prover reads
immediate assertions in a property module bound into the unit, and the
simulator reads the same rule as a concurrent assertion, either in the unit's
own bound checker or in a checker under ``formal/sim``.

``make formal`` runs every proof and the simulations of the extra checkers, and
fails on any failed, undecided or unreached result and on a missing tool.
``make -j2 formal`` runs two tasks at a time and took 27 minutes (1614
seconds) in its last run, on a machine shared with other jobs. ``formal/formal.mk`` can also be run on its
own with ``make -f formal/formal.mk formal``.

Sizes
-----

=====================  =========  ====================================
parameter              proved at  default
=====================  =========  ====================================
``FETCH_QUEUE_DEPTH``  2          4
``BTIC_ENTRIES``       4          16
``NUM_IRQ``            8          64
=====================  =========  ====================================

The TCMs keep their full address width. Their RAMs are cut out (see below), so
the bank size only sets the width of the initializer's counter.

How a proof is set up
---------------------

Each ``.sby`` file copies ``rtl/`` and ``formal/`` into its work folder and
reads a file list with paths from the repository root, so a proof sees the
same sources as a run from the root. A proof starts with ``rst_ni`` low in its
first cycle and, unless said otherwise, lets every other input of the unit
take any value in every cycle. Reset may come back later in the TCM and BTIC
proofs. The fetch and interrupt harnesses hold it high after the first cycle.

The SystemVerilog reader of the prover does not know ``$onehot`` and
``$onehot0``, which ``ams_secded_correct`` and ``ams_tcm_capture`` use. We do
not change the RTL for it. ``formal/common/slang_compat.sh`` rewrites each call
on a plain name into the same test with ``$countones`` in the proof's own copy
of the sources, and it fails if a call is left that it cannot rewrite.

Nets left undriven in a proof are free inputs, and a flop with neither reset
nor initial value starts from any value. We use the first for free RAM data and
the second for a symbolic address that stays fixed through a trace, because
the reader does not accept the ``anyseq`` and ``anyconst`` attributes.

Properties and results
----------------------

Results of one run of ``make -j2 formal``.
"Unbounded" means the property holds in every reachable state (abc ``pdr`` or
k-induction).
A bounded result holds for every trace of the stated number of cycles,
counted from the reset cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 26 26 14 8

   * - property
     - prover form
     - simulator form
     - method
     - result
   * - one TCM owner per cycle, the initializer counted as a requester
     - ``one_owner`` in ``ams_itcm_props`` and ``ams_dtcm_props``
     - ``one_owner`` and ``no_grant_in_init`` in ``ams_itcm_checker`` and
       ``ams_dtcm_checker``
     - unbounded
     - pass
   * - no hart grant while ``hart_block_i`` is high
     - ``no_hart_grant_blocked``
     - ``no_hart_grant_blocked`` in the same checkers
     - unbounded
     - pass
   * - a grant only with a request
     - ``*_grant_needs_request``
     - ``*_grant_needs_request`` in the same checkers
     - unbounded
     - pass
   * - initializer done after exactly 4096 cycles
     - ``init_duration``, ``init_done_not_busy``
     - ``init_duration`` in the same checkers
     - unbounded
     - pass
   * - offered slots in program order, none lost or repeated
     - ``slot0_at_reference_pc``, ``slot1_follows_slot0``,
       ``no_slot1_after_transfer``, ``nothing_before_first_redirect``
     - same names in ``ams_fetch_order_checker``
     - bounded (see below)
     - pass
   * - offered bytes are the ITCM's bytes
     - ``lower_half_from_itcm``, ``upper_half_from_itcm``
     - the fetch testbench's own order checker, which compares every
       offered slot with the program image
     - bounded
     - pass
   * - offered length and prediction agree with the instruction bits
     - ``length_matches_encoding``, ``compressed_upper_zero``,
       ``prediction_matches_rule``
     - same names in ``ams_fetch_order_checker``
     - bounded
     - pass
   * - no BTIC hit from an entry or fill older than the last flush
     - ``hit_is_fresh``, ``stale_entry_never_hits``,
       ``stale_fill_never_hits`` in ``ams_btic_props``
     - ``hit_is_fresh`` in ``ams_btic_checker``
     - unbounded
     - pass
   * - no halfword read before the last flush reaches a live BTIC fill
     - ``collected_lane0_fresh``, ``collected_lane1_fresh`` in the fetch
       harness
     - none (see below)
     - bounded
     - pass
   * - interrupt request on flops in cycle 2
     - ``request_in_cycle_two``, ``level_pending_follows_line``,
       ``request_above_level``
     - same names in ``ams_irq_latency_checker``
     - unbounded
     - pass
   * - handler issues exactly seven cycles after every take and tail chain,
       with no issue and no frozen cycle between, vector read done in the
       third cycle
     - ``entry_not_frozen``, ``vector_read_in_third_cycle``,
       ``nothing_issues_during_entry``, ``handler_issues_in_seventh_cycle``
       in ``ams_irq_entry_props``
     - same names in ``ams_irq_entry_checker``
     - unbounded (k-induction, whole hart)
     - pass
   * - induction helpers of the hart proof: the vector read through fetch,
       and the divider and pipeline invariants of the back end
     - helpers in ``ams_irq_entry_props`` and ``ams_divide_props``
     - same names in ``ams_irq_entry_checker`` and ``ams_divide_checker``
     - unbounded (k-induction, whole hart)
     - pass

Times of one ``make -j2 formal`` run, in seconds of wall clock:

=============================  ====  ===============================  ====
task                           time  task                             time
=============================  ====  ===============================  ====
``fetch_order miss_bmc``       286   ``fetch_order miss_cover``       33
``fetch_order btic_bmc``       208   ``fetch_order btic_cover``       192
``fetch_order calm_bmc``       406   ``fetch_order calm_cover``       38
``fetch_order calm_btic_bmc``  207   ``fetch_order calm_btic_cover``  200
``tcm itcm``                   3     ``tcm dtcm``                     3
``btic prove``                 39    ``btic cover``                   24
``irq prove``                  7     ``irq cover``                    4
``core entry_prove``           214   ``core entry_cover``             676
=============================  ====  ===============================  ====

The two ``core`` tasks were timed in a later run than the others, on a busier
machine (load average near 40 on 8 cores). Earlier single runs under less
load took 127 seconds for ``core entry_prove`` and 371 for
``core entry_cover``.

The fetch, BTIC and interrupt proofs each have a cover task next to them,
and the target fails if a cover is not reached, so a proof cannot pass by
assuming its traces away. The TCM proofs have none, because every grant
comes after the 4096 cycles of the initializer. To see that the properties can fail,
we ran the TCM, BTIC and interrupt proofs once each on a scratch copy of the
RTL with a one-line fault (an initializer that ends a cycle early, a slave
flush that leaves the BTIC entries valid, a level compare off by one), and
each run failed.

The simulator forms of the TCM properties run in ``make test-tcm`` with the
existing checkers. The others run in ``make formal``: ``tb_fetch`` and
``tb_fetch_small`` (the fetch unit testbench, 20000 cycles, seed 1) with
``formal/sim/fetch_props_sim.f``, and ``tb_irq`` and ``tb_irq_small`` with
``formal/sim/irq_props_sim.f``. All four pass. The simulator forms of the
hart's interrupt proof run in every top-level program of ``make test-top``
instead. ``ams_irq_entry_checker`` is among the RTL checkers, and the
testbench's file list binds ``formal/sim/ams_divide_checker.sv`` into
``ams_backend``.

TCM ownership
-------------

The property module is bound into ``ams_itcm`` and ``ams_dtcm``, whose every
input is free. The initializer is treated as one more requester, so the
grants and ``init_busy`` are one-hot or zero together. For the initializer we
count the cycles since reset, saturating at 4096, and prove that
``init_done_o`` is high exactly when the count has reached 4096. The helper
assertion ``init_addr_follows_count`` (the initializer's address equals the
low bits of the count while it is busy) is what lets the prover close the
proof without walking all 4096 cycles, so no counter abstraction or smaller
bank was needed.

Fetch order
-----------

``formal/fetch/ams_fetch_order_harness.sv`` drives ``ams_fetch`` as the back
end and the ITCM would, with free redirects, grants, freezes, issue counts,
BTIC notices, slave flushes, CSR writes and PMP answers. The interrupt vector
read is left off (``redirect_vector_i`` low). Its assumptions in every task are
those of the back end's contract: ID takes at most the valid slots, nothing
while a redirect or freeze is valid, and a grant comes only with a request.

A reference pc is set by every redirect and moves on by every instruction ID
takes, to the instruction's predicted target when it is marked predicted
taken and past its own length otherwise. Slot 0 must be at the reference pc
and slot 1 must follow slot 0, which rules out a lost, repeated or reordered
instruction. A second check ties the bytes to memory. One packet address and
its 64 data bits are symbolic and fixed for the whole trace, a granted read of
that packet returns them a cycle later, and every halfword offered from that
packet must equal them.

The proof does not converge by induction, and plain bounded checking grows
three to four times more costly with every cycle once instructions are
offered. We tried twice to close it. abc ``pdr`` on the ``miss``
configuration was still undecided after 25 minutes. k-induction at depth 4
fails on ``upper_half_from_itcm``, from a start state whose queue holds a
packet of the symbolic address with other data. Closing it needs invariants
that tie every halfword in IF2, IF3, the IF2 hold register, the carry, the
collection register, the queue and every BTIC fill and entry to the ITCM, and
every address among them to the reference pc. We have not written them, so
the fetch order proof stays bounded. We narrow the free data, and the bounds
are what fits the time limit:

* every halfword read from ITCM is one of eight values (``c.nop``, ``c.j -4``,
  ``c.beqz +6``, ``c.bnez -2``, the lower halves of ``addi``, ``jal`` and
  ``beq``, and ``0x8001``), which keeps 16- and 32-bit instructions, split
  instructions, taken and not-taken transfers in both directions and far
  ``jal`` targets;
* a back end redirect lands in the first 128 bytes of ITCM or of address zero,
  which is outside ITCM and faults;
* the check bits are free, so corrected and uncorrectable packets still occur.

The harness runs in four configurations, each as a bounded task and a cover
task. The ``miss`` configurations replace the BTIC with a stand-in that never
hits and lets the prover choose whether a fill is free. The ``calm`` ones also
grant every read, raise no freeze and let ID take every offered instruction,
which buys one or two more cycles. The two with ``ams_btic`` add the
freshness check described under *BTIC freshness*.

==============  ============  =========================  ======
configuration   BTIC          back end and ITCM          bound
==============  ============  =========================  ======
``miss``        never hits    free                       8
``btic``        ``ams_btic``  free                       7
``calm``        never hits    calm                       9
``calm_btic``   ``ams_btic``  calm                       9
==============  ============  =========================  ======

The bound counts cycles from the reset cycle (cycle 0). A redirect in cycle 1
is offered in cycle 4, and the covers show what else lies inside: a 32-bit
instruction split across two packets, two instructions taken in one cycle and
the symbolic packet in cycle 4, the target of a predicted-taken transfer
taken by ID in cycle 7, and the first BTIC hit offered in cycle 8. The
``btic`` task thus stops before the target of a lookahead redirect is
offered, and only the ``calm_btic`` task reaches a hit. A hit on an entry
written after a flush needs more cycles than any bound, and the simulator form
checks it over long random runs instead.

The bounds fall short of a BTIC round trip. The ``calm_btic`` cover task runs
to 13 cycles and reaches, in one trace, a miss whose fill is written into an
entry (cycle 10), a hit on that entry (cycle 11), ID taking the hit's target
and a back end redirect after it (cycle 12). A bounded proof would need a
bound of 13 cycles to hold over that sequence. ``calm_btic`` at 10 cycles
took 12 minutes. A narrower run (clean words, no PMP refusal, no BTIC CSR
write or flush) solved 8 cycles in 2 minutes, each cycle about four times
dearer than the one before, which puts 13 cycles at many hours. Ordering across a completed fill, its hit and a
redirect from the hit's stream is therefore checked by simulation only.

Outside ``make formal`` we ran the two ``calm`` configurations once at a bound
of 10 cycles, and both passed, in 8 and 12 minutes on a shared machine.

BTIC freshness
--------------

A flush is ``fence.i`` or a hart store into ITCM (the BTIC notice) or a slave
port write into ITCM. The property module keeps one shadow bit per entry and
per fill that says that all its halfwords were collected after the last
flush. A flush clears every bit, a fill that opens sets its own, and an entry
takes its fill's bit when the fill retires into it. Every hit must come from
an entry or fill whose bit is set. The helpers ``valid_entry_is_fresh`` and
``live_fill_is_fresh`` make the proof inductive.

This proof covers ``ams_btic`` alone, where "collected" means handed to the
BTIC. The ``btic`` and ``calm_btic`` fetch tasks close the gap to the ITCM
read. The harness marks a lane in IF2, IF3 or the collection register stale
when a flush comes in or after the cycle of its read, and asserts that no
stale lane is collected into a live fill. This needs two assumptions that hold
in the hart: the back end refetches in the cycle after every flush, and a
slave write owns ITCM in its cycle, so no fetch read is granted beside it.
The check holds within the bounds of both tasks. The first collection after a
flush is reached in cycle 8, so it is inside the 9-cycle bound of
``calm_btic`` only. There is no simulator form of this check. The fetch
testbench changes the code at every flush and compares every offered
instruction with the current image, which catches a stale hit directly.

Interrupt entry
---------------

The interrupt controller is proved alone at 8 sources, on the synchronized
lines, since the synchronizers sit in ``ams_top``. We prove that a level
source's pending bit follows its line, and that the best enabled pending
priority above the threshold and the level in cycle 0 is on ``req_o`` and
``req_prio_o`` in cycle 2, unless an entry, an ``mret``, an exception or a
controller CSR write empties the tree in cycle 0 or 1.

The rest of the 10-cycle entry lies in the hart: the take in WB in cycle 2,
the vector read in cycles 3 to 5 and the handler's issue in cycle 9, seven
cycles after the take, so the handler is in EX in cycle 10.
``formal/irq/core.sby`` proves this on the whole hart (``ams_core``) at the
small sizes, by k-induction at depth 9, so it holds from every reachable
state. That covers every take and every tail chain, whatever fetch has in
flight from ITCM and whatever the divider is doing, because the proof does
not choose the program. ``formal/irq/ams_irq_entry_props.sv`` holds the
properties, bound on the same signals as ``ams_irq_entry_checker``, which
holds them as concurrent assertions:

* the entry cycle is not frozen and holds the slots off
  (``entry_not_frozen``);
* the vector read ends exactly three cycles after the entry
  (``vector_read_in_third_cycle``);
* nothing issues and no cycle is frozen in the six cycles after the entry,
  and the handler issues in the seventh (``nothing_issues_during_entry``,
  ``handler_issues_in_seventh_cycle``).

The hart keeps its take decision in WB, the release rule, the freeze and the
whole multiplier and divider. Nothing inside ``ams_core`` is cut out. What we
narrow is its surroundings, in ``formal/irq/ams_irq_core_env.sv``, to what
``ams_top`` gives once the TCM initializer is done:

* ``tcm_ready_i`` is high;
* no slot freezes a cycle in which ``slot_hold_o`` is high, and a slave write
  into ITCM and a used slot come only in frozen cycles;
* outside a frozen cycle each TCM grants the hart's data request, and ITCM
  grants a fetch request when no data request is present.

Every other input is free in every cycle, the ITCM and DTCM read data and the
debugger's requests included, so the code and data in the TCMs are arbitrary
and may change between reads. Each of these assumptions can be met in every
state (hold ``freeze_i`` low and answer every request), so none of them can
cut a trace short or hide an entry.

The debugger needs no assumption. Halt and resume requests and register
accesses may come in any cycle, and every entry still holds. WB does not take
a halt while an entry is under way (``halt_ready`` in ``ams_wb_commit`` waits
for ``irq_entry_busy_i``), and a halted or stepping hart takes no interrupt,
so a halt never falls inside an entry. The slot hold cannot be dropped in the
same way, because the properties themselves say that no cycle of the entry is
frozen. Without it the induction fails on ``nothing_issues_during_entry``.
In ``ams_top`` it holds by construction, since ``ams_slot_counter`` keeps
``slot_o`` low while ``hold_i`` is high and moves a slot that falls due to
the first cycle after the hold.

Induction needs helpers, which are asserted and so proved as well:

* in ``ams_irq_entry_props``, the vector redirect leaves the back end one
  cycle after the entry, its read is granted at once, and the vector flag is in
  IF2 two cycles and in IF3 three cycles after the entry;
* in ``formal/common/ams_divide_props.sv``, bound into ``ams_backend``, the
  pipeline invariants around the divider and ``wfi`` listed under *Mutant
  M005*.

Each helper has a simulator form of the same name, the vector read helpers in
``ams_irq_entry_checker`` and the divider invariants in
``formal/sim/ams_divide_checker.sv``. An equality of the prover's form
becomes two implications there, the reverse one named ``*_needs_entry``.
Both checkers run in every top-level program,
and none of them fired in any program of ``make test-top``. To see that each
new assertion can fail, we broke the RTL on a scratch copy, one fault at a
time, and ran one program on each copy. A star stands for the three stages
(``ex``, ``mem`` and ``wb``).

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - fault
     - program
     - assertions that fired
   * - IF1 keeps its vector flag after the read
     - ``irq_latency``
     - ``vector_read_granted``
   * - no vector flag on the entry's redirect
     - ``irq_latency``
     - ``vector_redirect_after_entry``, ``vector_in_if2``, ``vector_in_if3``
   * - vector flag on every WB redirect
     - ``irq_exception``
     - ``vector_redirect_needs_entry``, ``vector_in_if2_needs_entry``
   * - entry's redirect not valid
     - ``irq_latency``
     - ``vector_redirect_valid``
   * - IF2 vector flag never set
     - ``irq_latency``
     - ``vector_in_if2``, ``vector_in_if3``
   * - IF2 vector flag never cleared
     - ``irq_latency``
     - ``vector_in_if2_needs_entry``, ``vector_in_if3_needs_entry``
   * - IF3 vector flag never set
     - ``irq_latency``
     - ``vector_in_if3``
   * - IF3 vector flag never cleared
     - ``irq_latency``
     - ``vector_in_if3_needs_entry``
   * - divide with an exception from ID
     - ``muldiv``
     - ``divide_never_traps_in_*``, ``no_redirect_while_iterating``
   * - divider stays in its done state
     - ``muldiv``
     - ``iterating_has_divide``
   * - divider counts from 1
     - ``muldiv``
     - ``divide_in_mem_first_step``, ``divide_in_wb_second_step``
   * - divider done after one step
     - ``muldiv``
     - ``divide_in_mem_or_wb_iterates``, ``waiting_divide_busy``
   * - issue not blocked by a divide
     - ``muldiv``
     - ``waiting_divide_alone``, ``divide_in_mem_alone``, ``divide_in_wb_alone``
   * - divide in slot A does not end the group
     - ``muldiv``
     - ``divide_youngest_in_*``
   * - two divides may pair
     - ``muldiv``
     - ``one_divide_in_mem``, ``one_divide_in_wb``
   * - issue not blocked by a ``wfi``
     - ``irq_wfi``
     - ``nothing_behind_wfi_in_mem``, ``nothing_behind_wfi_in_wb``
   * - ``wfi`` waits with no ``wfi`` in WB
     - ``irq_wfi``
     - ``waiting_wfi_in_wb``
   * - a divide may pair behind a ``wfi``
     - ``irq_divide``
     - ``no_divide_behind_wfi``
   * - issue not held while halted
     - ``debug_halt``
     - ``pipe_empty_while_halted``, ``no_divide_while_halted``
   * - every instruction marked slot B
     - ``irq_latency``
     - ``one_slot_b_in_*``
   * - lone classes routed to pipe 1
     - ``irq_latency``
     - ``lone_class_in_pipe0_*``
   * - lone classes may pair
     - ``irq_latency``
     - ``lone_classes_alone_in_*``

Three more faults went unnoticed by the program we chose, because it never
reached the case: no divide abort on a WB redirect with the divide in MEM
(``irq_divide``), the halt flag set on the request (``debug_halt``) and issue
not blocked by a divide (``debug_step``). The assertions they aimed at fired
on other faults above.

The proof counts from the take, so it does not show that WB takes a request
in the cycle it arrives. WB takes it from ``req_o`` in that same cycle
(``take_ready`` in ``ams_wb_commit``) unless an ``mret`` or a controller CSR
write is in WB, a debug halt is due or a peripheral access waits for its
response.

The ``entry_cover`` task shows that the proof is not vacuous, with a trace
from reset in which an interrupt is taken and its handler issues. The proof's
surroundings are narrowed further in
``formal/irq/ams_irq_core_cover_env.sv``: ITCM returns a fixed program with
correct check bits, source 1 is held high, and there is no slot, no
debugger and no bus response. The program writes ``mie``, ``mirqvec``, the
priority and the enable of source 1 and then sets ``mstatus.MIE``, and then
loops. Each of these CSR writes refetches at WB, which makes the trace long.
The take comes in cycle 40, and the handler, at the address in its vector
table entry, issues in cycle 47. The task starts every flop without a reset
from zero, which is one state that power-up may give, so that the solver
carries no free state, and it checks its cover points from cycle 36 on only.
It reaches ``cover_entry`` in cycle 40 and ``cover_handler_at_vector`` and
``cover_handler_issue`` in cycle 47, in about 6 minutes.

To see that the proof can fail, we ended the slot hold of ``ams_irq_entry`` a
cycle early on a scratch copy of the RTL, and the task failed on
``handler_issues_in_seventh_cycle``.

Mutant M005
-----------

Mutant M005 widens the divider abort from a WB redirect with the divide in
MEM to every WB redirect. No test kills it, and ``formal/mutant/m005.sby``
proves it equivalent to the unmutated back end. ``make formal-mutant-m005``
runs its two tasks, and ``make mutants`` calls that target through the
table.

The mutated line drives only the abort input of the divider, so the mutated
back end behaves exactly as the unmutated one if a divider aborted by the
mutated rule would always agree with the real one. The ``shadow`` task
binds such a second divider into the unmutated ``ams_backend``. It gets the
same enable, start, operation and operands as the real divider, and its
abort is the right-hand side of the row's new line, which
``formal/mutant/check_row.sh`` finds in the bind before the proof starts (it
also fails the task when the row no longer names its line). The task asserts
that both dividers agree in every cycle on busy, done and the result, on
their state and step count, and on their data registers while they are not
idle. It holds by k-induction at depth 4, from every reachable state of the
back end with every input free, in 17 seconds. To see that it can fail, we
dropped the MEM term from the shadow's abort on a scratch copy, and the task
failed.

The two aborts differ only on a WB redirect, and a WB redirect never starts
a divide in the same cycle, so the extra abort matters only while the divider
iterates. One invariant of the unmutated design rules that out:

* ``no_redirect_while_iterating``: a WB redirect in an enabled cycle with the
  divider iterating always aborts it already.

The ``invariant`` task proves it on its own, and the ``shadow`` task proves it
again with the shadow. It needs these helpers, all in
``formal/common/ams_divide_props.sv`` and proved by k-induction at depth 4 on
the back end alone:

* while the divider iterates, a divide is in MEM, in WB or waiting after WB;
  a divide in MEM is in its first step and one in WB in its second;
* a divide has nothing younger behind it in any stage, is the younger of its
  pair, never carries an exception or a peripheral flag, and there is at
  most one in each stage;
* the classes that issue alone are in pipe 0 with nothing beside them, and a
  pair holds exactly one younger instruction;
* a ``wfi`` in MEM or WB has nothing behind it, a waiting ``wfi`` is in WB
  and has no divide with it, and a halted hart has an empty pipeline and an
  idle divider.

We first tried a miter of two whole copies of ``ams_backend`` with every
output and flop compared. Its induction step was still open after 10 minutes
at depths 2 and 3, and abc ``pdr`` on a miter of the outputs alone was
undecided after 30 minutes, so the shadow divider takes its place.

Abstractions
------------

=========================  ===================================================
proof                      what is cut out or narrowed
=========================  ===================================================
TCM                        ``ams_ram72`` replaced by ``formal/common/
                           ams_ram72_free.sv``, whose read data is free in every
                           cycle. Ownership never depends on RAM contents.
fetch, every task          ``ams_secded_syndrome`` and ``ams_secded_correct``
                           replaced by ``formal/common/ams_secded_free.sv``: the
                           check field is the syndrome and its two low bits the
                           flags, so every corrected data and flag combination
                           a real word can give is still possible. SECDED
                           itself is covered by the TCM unit test.
fetch, every task          eight-value halfword alphabet, redirect targets in
                           two 128-byte windows, reset only in the first cycle
fetch, ``miss``, ``calm``  ``ams_btic`` replaced by ``formal/common/
                           ams_btic_miss.sv``, which never hits
fetch, ``calm*``           every read granted, no freeze, ID takes every
                           offered instruction
BTIC                       the unit alone, every input free
interrupt, controller      the controller alone at 8 sources
interrupt, hart            ``ams_core`` whole at the small sizes, its
                           surroundings narrowed as under *Interrupt entry*,
                           TCM read data free. The cover task also fixes the
                           ITCM program and starts flops without reset at zero.
M005                       ``ams_backend`` whole with a second divider bound
                           in, every input free
=========================  ===================================================

Files
-----

================================  ==============================================
file                              contents
================================  ==============================================
``formal/formal.mk``              ``make formal`` and one target per proof task
``formal/common/``                reset start, free RAM, SECDED and BTIC stand-ins,
                                  reader workaround, divider invariants of the
                                  back end
``formal/tcm/``                   TCM property modules, binds, file list, tasks
``formal/fetch/``                 fetch harness, file lists, tasks
``formal/btic/``                  BTIC property module, bind, file list, tasks
``formal/irq/``                   interrupt property modules, hart
                                  surroundings, binds, file lists, tasks
``formal/mutant/``                shadow divider of mutant M005, its bind, row
                                  check, file lists and tasks
``formal/sim/``                   simulator checkers, binds and file lists
================================  ==============================================
