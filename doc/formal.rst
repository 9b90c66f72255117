Formal proofs
=============

We prove a few properties of the design with SymbiYosys at small sizes, where
simulation finds bugs least easily: exclusive ownership of the TCMs, program
order through the fetch unit, freshness of the BTIC after a flush, the
latency of an interrupt request, in the controller and in the whole hart,
the frame a stacked interrupt entry writes, the commit cycle of float ops in
the whole hart, and the compare of the lockstep unit.
Every property exists twice. The prover reads
immediate assertions in a property module bound into the unit, and the
simulator reads the same rule as a concurrent assertion, either in the unit's
own bound checker or in a checker under ``formal/sim``.

``make formal`` runs every proof and the simulations of the extra checkers, and
fails on any failed, undecided or unreached result and on a missing tool.
``make -j2 formal`` runs two tasks at a time and took 25 minutes (1509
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
of the sources, and it fails if a call is left that it cannot rewrite. The
reader also takes ``'1`` inside a cast to a named type as a single bit, so
``mem_size_e'('1)`` in the lockstep package read as ``2'b01``, where the
simulator and synthesis read ``2'b11``. The script spells such a cast out as a
fill of the type's width (``mem_size_e'({$bits(mem_size_e){1'b1}})``).

Nets left undriven in a proof are free inputs, and a flop with neither reset
nor initial value starts from any value. We use the first for free RAM data and
the second for a symbolic address that stays fixed through a trace, because
the reader does not accept the ``anyseq`` and ``anyconst`` attributes.

Properties and results
----------------------

Results of one run of ``make -j2 formal`` before register stacking, with its
depths and times. With the stacking sequencer in the RTL, the entry proof,
the float latency proof and the two M005 tasks hold the stacking enable and
the frame bit clear (see *Stacked interrupt entry*), and every task of
``make formal`` and both M005 tasks passed again in the CI run at 159f6f2.
The rows of stacking below were run on their own.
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
   * - every valid BTIC entry holds a line as a fill collects it, and valid
       tags differ
     - ``warm_entries_sound``, ``warm_tags_distinct`` in the fetch harness,
       assumed at the start of the ``warm`` tasks
     - ``valid_entry_line_sound``, ``valid_tags_distinct`` in
       ``ams_btic_line_checker``
     - not proved, simulation only
     - simulation passes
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
   * - every doubleword of a stacked frame written in its cycle, at its
       address, with the registers and CSRs as the take leaves them, or not
       written after a bad base, a refusal or a vector fault, and the frame
       fault, x2, ``mscratch`` and the frame bits after it
     - ``frame_write_*``, ``x2_*``, ``only_x2_written``,
       ``take_sets_frame``, ``mscratch_takes_x2``, ``vector_fault_*``,
       ``frame_fault_*`` in ``ams_stack_props``
     - same names in ``ams_stack_frame_checker``
     - k-induction at depth 9, whole hart (``stack prove``, and ``stack
       save`` with no stacked ``mret``)
     - undecided
   * - slots held and nothing frozen from the take to the frame check, no
       commit before it, no load or store issued in the handler's first two
       cycles, no issue in the frame check cycle, and the handler's issue in
       ``w + 7``, or in ``w + 9`` for a first load or store after a stacked
       take
     - ``stacked_slots_held``, ``nothing_commits_before_frame_check``,
       ``no_entry_during_frame``, ``no_memory_issue_in_handler_start``,
       ``frame_check_frozen``, ``handler_issues_in_seventh_cycle``,
       ``memory_handler_issues_in_ninth_cycle``
     - same names in ``ams_stack_frame_checker``
     - k-induction at depth 9, whole hart (``stack prove``, and ``stack
       save`` with no stacked ``mret``)
     - undecided
   * - induction helpers of stacking: the sequencer's write, read and fault
       states against the take and the ``mret``, and the empty pipeline
       behind a stacked take
     - ``sequencer_*``, ``save_*``, ``restore_*``, ``fault_*`` in
       ``ams_stack_props``
     - same names in ``ams_stack_frame_checker``
     - k-induction at depth 9, whole hart (``stack prove``, and ``stack
       save`` with no stacked ``mret``)
     - undecided
   * - a float op that is not flushed commits in its third moving cycle after
       issue (``fdiv.s`` and ``fsqrt.s`` in the 18th), writing rd through its
       pipe's port and its flags into ``fflags``, and a flushed one writes
       neither
     - ``commits_in_third_cycle``, ``commit_*``, ``flushed_op_never_commits``,
       ``iter_*``, ``nothing_issues_behind_iter``, ``write_accounted``,
       ``fflags_from_commits`` in ``ams_fpu_latency_props``
     - ``commits_in_third_cycle``, ``dropped_*``,
       ``iter_commits_in_cycle_18`` and the same records in
       ``ams_fpu_latency_checker``
     - unbounded (k-induction, whole hart, FPU datapath cut)
     - pass
   * - induction helpers of the float proofs: the records against the stages,
       and the ``fdiv.s`` and ``fsqrt.s`` invariants
     - helpers in ``ams_fpu_latency_props`` and ``ams_fpu_iter_props``
     - none
     - unbounded (k-induction, whole hart)
     - pass
   * - lockstep flags and error exactly four cycles after a compared
       difference and never without one, clear against a new difference,
       stickiness, nothing before the compare is armed
     - ``*_four_after_difference``, ``*_need*_cause``, ``*_sticky``,
       ``*_cleared``, ``quiet_until_armed``, ``groups_exact``,
       ``error_exact`` in ``ams_lockstep_props``
     - the same rules in ``ams_lockstep_compare_checker``, one
       ``group_*`` assertion per group and ``outputs_exact`` for both exact
       ones, with ``clear_loses_to_difference`` and ``error_is_any_group``
     - unbounded (full width, no self-test; narrowed, with self-test)
     - pass
   * - checker hart reset and inputs two cycles behind the main hart
     - ``checker_reset_two_late``, ``checker_inputs_two_late``
     - same names
     - unbounded
     - pass
   * - self-test result: cleared at a start, set by a group without a
       difference or by a walk cut short, sticky
     - ``test_fail_*`` in ``ams_lockstep_props``
     - ``test_fail_*`` and ``procedure_passes``
     - unbounded for the start and stickiness, bounded for the rest
     - pass

Times of one ``make -j2 formal`` run, in seconds of wall clock, with the CPU
time of the task in parentheses:

=============================  =========  ===============================  =========
task                           time       task                             time
=============================  =========  ===============================  =========
``fetch_order miss_bmc``       803 (595)  ``fetch_order miss_cover``       25 (24)
``fetch_order btic_bmc``       244 (169)  ``fetch_order btic_cover``       72 (70)
``fetch_order calm_bmc``       238 (186)  ``fetch_order calm_cover``       25 (25)
``fetch_order calm_btic_bmc``  414 (249)  ``fetch_order calm_btic_cover``  136 (131)
``fetch_order warm_bmc``       276 (247)  ``fetch_order warm_cover``       85 (82)
``tcm itcm``                   2 (1)      ``tcm dtcm``                     1 (1)
``btic prove``                 12 (11)    ``btic cover``                   11 (10)
``irq prove``                  2 (1)      ``irq cover``                    1 (1)
``core entry_prove``           88 (106)   ``core entry_cover``             255 (246)
``fpu_latency prove``          35 (39)    ``fpu_latency cover``            193 (185)
``lockstep detect``            29         ``lockstep selftest``            30
``lockstep walk_bmc``          44         ``lockstep narrow_bmc``          19
=============================  =========  ===============================  =========

The machine was shared with other jobs, under a load average of about 25 on
8 cores, and the times of a task vary from run to run by up to a factor of
three. The ``lockstep`` tasks were timed on their own with ``make -j2``,
without CPU times. The two ``core`` tasks, with the FPU in the hart, and the
two ``fpu_latency`` tasks were also timed on their own, the proofs alone and
the covers side by side, under a load average of about 25. Before the FPU,
``core entry_prove`` took 164 seconds and ``core entry_cover`` 467 in the
whole run, and 127 and 371 in single runs under less load, so the FPU has
not made them slower. The two new tasks add about 4 minutes of CPU time to
``make formal``, and ``make formal-fpu-faults`` (one job, 230 seconds) about
4 minutes more.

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
``formal/sim/fetch_props_sim.f``, which also binds ``ams_btic_line_checker``
into the BTIC, ``tb_irq`` and ``tb_irq_small`` with
``formal/sim/irq_props_sim.f``, ``tb_lockstep_sva`` at seeds 1 to 3 with
``formal/sim/lockstep_props_sim.f``, and ``tb_fpu_latency_sva`` (the hart on
random float code, 20000 cycles) at seeds 1 and 2 with
``formal/sim/fpu_latency_sim.f``. All of them pass. The simulator forms of the
hart's interrupt proof run in every top-level program of ``make test-top``
instead. ``ams_irq_entry_checker`` is among the RTL checkers, and the
testbench's file list binds ``formal/sim/ams_divide_checker.sv`` into
``ams_backend`` and ``formal/sim/ams_fpu_latency_checker.sv`` into both
harts' ``ams_core``.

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
``warm``        ``ams_btic``  calm, order checks only    7
                warm start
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
dearer than the one before, which puts 13 cycles at many hours. A completed
fill, its hit and a redirect from the hit's stream in one trace are therefore
checked by simulation only. The warm start below proves the order of the
instructions around a hit on any entry that a fill could have written.

Outside ``make formal`` we ran the two ``calm`` configurations once at a bound
of 10 cycles, and both passed, in 8 and 12 minutes on a shared machine.

Warm BTIC start
~~~~~~~~~~~~~~~

A hit need not wait for a round trip if the BTIC already holds entries when
the trace starts. The ``warm`` configuration resets the fetch unit as the
others do, except for the BTIC entries. The task's script frees their valid,
tag and lock bits and the round-robin pointer in the reset cycle (with the
prover's ``abstract`` pass), and the entry lines have no reset, so the entries
come out of reset holding anything. In cycle 1 the harness assumes that no two
valid entries share a tag and that every valid entry holds a line as a fill
would have collected it from its tag:

* the stream from the tag as IF3 predecodes it (boundaries, 32-bit and taken
  flags), 16 bytes of it or exactly up to the end of its first
  predicted-taken transfer, with that transfer's target;
* zeros with a fault for a halfword outside ITCM, and inside ITCM a fault only
  for an uncorrectable error, shared by the halfwords of one packet;
* zeros in every field past the count;
* the words this proof's ITCM returns, which are the symbolic packet's own
  data where the line covers it and halfwords of the alphabet elsewhere.

For example, an entry tagged 0x8000_0010 may hold ``c.nop`` and ``c.j -4``.
Its count is 2, the taken flag is on the second halfword and the transfer's
target is 0x8000_000E. The first three rules are ``btic_line_sound`` in
``formal/common/ams_btic_line_pkg.sv``, and the last is in the harness. The
fills start empty.

A redirect in cycle 1 puts a transfer in IF3 in cycle 3, and the earliest hit
on a start entry is supplied in cycle 4. The ``warm_cover`` task reaches,
within the 7 cycles of the bound, that hit (cycle 4), and ID taking its
target, a back end redirect after the hit and a miss that opens a fill after
it (all in cycle 5). Its log gives each of these a cycle later, because the
cover points sit in clocked blocks and see the values before the edge.

The warm start makes the whole hit path live from cycle 1, and every cycle
from 5 on costs far more than in the tasks from reset. The byte and encoding
checks are the dear part. With the order properties alone, cycle 5 was solved
in 11 seconds, and with every property it was still open after 8 minutes of
CPU time. The ``warm`` tasks therefore check the five order properties only
(``CHECK_BYTES`` off and no freshness check), with the calm back end.

Every run below used 4 BTIC entries and a queue depth of 2, on a shared
machine under a load average of about 25 on 8 cores, so the CPU time of the
prover stands for the time on one free core. Only the first two are in
``make formal``, with the times of its last run. ``warm_bmc`` took 165 to 262
seconds of CPU time in three runs.

.. list-table::
   :header-rows: 1
   :widths: 14 30 16 8 18 14

   * - task
     - back end and narrowing
     - checks
     - bound
     - result
     - wall (CPU) s
   * - ``warm_bmc``
     - calm
     - order
     - 7
     - pass
     - 276 (247)
   * - ``warm_cover``
     - calm
     - cover points
     - 7
     - all reached
     - 85 (82)
   * - one run
     - free
     - order
     - 7
     - pass
     - 594 (386)
   * - one run
     - calm, clean words, no PMP refusal, no BTIC CSR write or flush, at
       most one valid entry
     - order
     - 8
     - pass
     - 500 (295)
   * - one run
     - calm
     - every property
     - 7
     - cycle 5 open, stopped
     - 865 (526)
   * - one run
     - calm, at most one valid entry, no faults in the lines
     - every property
     - 7
     - cycle 5 solved after 238 s, stopped in cycle 6
     - not kept
   * - one run
     - calm
     - order and encoding, no symbolic packet
     - 7
     - cycle 5 solved after 97 s, stopped in cycle 6
     - not kept

To see that the ``warm_bmc`` task can fail, we offset the address of the second
packet a hit supplies by one packet on a scratch copy of the RTL, and the task
failed on ``slot1_follows_slot0`` in cycle 5.

A bounded result from this start holds for every start state that meets the
assumption, whatever ran before it, so it covers hits on entries written at
any earlier time, which no bound from reset reaches. It covers misses, fills
that open and collect, and redirects before and after a hit. It does not cover:

* states with instructions in flight at the start, since the queue, the
  stages and the fills start empty, so a fill opened in the trace never
  writes its entry within the bound;
* the bytes and encodings of what a hit supplies, and the freshness check of
  collected lanes, which only the tasks from reset check;
* the new stream of a redirect after a hit, which reaches ID three cycles
  later, past the bound.

The assumption itself is not proved. Its simulator form,
``ams_btic_line_checker`` in ``formal/sim`` (``valid_entry_line_sound`` and
``valid_tags_distinct``), checks every valid entry in every cycle of
``tb_fetch`` and ``tb_fetch_small``, and both pass. With the entries written
with bit 0 of the transfer target set, on a scratch copy of the RTL, it fired
in ``tb_fetch_small``. That an entry holds the current ITCM words is checked
in simulation only, by the testbench's order checker, which compares every
offered instruction with the program image.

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

The hart keeps its take decision in WB, the release rule, the freeze, the
whole multiplier and divider and the whole FPU, its datapath included.
Nothing inside ``ams_core`` is cut out. What we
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
  M005*;
* in ``formal/common/ams_fpu_iter_props.sv``, bound into ``ams_core``, the
  same invariants for ``fdiv.s`` and ``fsqrt.s``, listed under *Float op
  latency*. They became necessary with the FPU, because the divider helpers
  now count integer divides only. Without them the induction fails, first on
  ``no_redirect_while_iterating`` (a done ``fdiv.s`` unit hides the abort of
  an iterating integer divide) and then on
  ``handler_issues_in_seventh_cycle`` (a waiting entry that is neither kind of
  divide holds issue forever).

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

Stacked interrupt entry
-----------------------

With ``mstack.EN`` set, an interrupt take in WB (cycle ``w``) also saves a
frame. The sequencer moves x2 down by 80 bytes in ``w + 1`` and writes the
ten doublewords DW0 to DW9 in ``w + 1`` to ``w + 10``, one a cycle, through
the hart's DTCM request. Cycle ``w + 10`` is frozen for the hart. The handler
still issues in ``w + 7`` and is in EX in ``w + 8``, 10 cycles after the
request, but commits in ``w + 11`` at the earliest.

The proofs written before stacking keep their meaning with stacking off.
The hart's entry proof (``core entry_prove``), the float latency proof and
the two M005 tasks bind ``formal/stack/ams_stack_off_env.sv``, which assumes
that ``mstack.EN`` and FRAME stay clear, so no take stacks and no ``mret``
unstacks, and asserts as helpers that the sequencer stays idle with no
exchange, fault or read of its own. With that, all four closed again at
their old depths.

Stacked takes are proved in two tasks of their own on the whole hart. In
``stack prove`` (``make formal-stack-prove``) the program is free, so the
enable may be set or clear at any take and any ``mret`` may unstack.
``stack save`` (``make formal-stack-save``) is the same task with one
assumption added, in ``formal/stack/ams_stack_save_env.sv``: no ``mret``
reaches WB with FRAME set, so no frame is ever read back. Both bind
``formal/stack/ams_stack_props.sv`` into ``ams_core``, which states what the
frame holds. The expected values come from
``formal/common/ams_stack_frame_track.sv``, which works out each cycle of a
stacked take from the architectural state alone: the register file, the
CSRs, the controller's saved level and the PMP registers. It checks both
words of every doubleword as a machine-mode store with a PMP function of its
own, written from the privileged specification, builds the status word from
the layout in ``formal/common/ams_stack_frame_pkg.sv`` and encodes the check
bits with ``ams_secded_enc``. It does not read the sequencer. The properties
are:

* ``frame_write_when_due``: in ``w + 1 + k`` the hart requests DTCM exactly
  when DW k is due, which is when the base is good, no earlier doubleword
  was refused, no vector fault came in ``w + 3`` (for k above 2) and both
  words of DW k pass the PMP check;
* ``frame_write_is_store``, ``frame_write_address`` and ``frame_write_data``:
  that request writes the whole 72-bit word at ``base + 8k``, and its data
  is DW k as the frame table of the specification lays it out, with the
  registers, ``mepc``, ``fcsr`` and the status word as the take leaves them;
* ``x2_takes_base`` and ``only_x2_written``: in ``w + 1`` the only register
  write is x2 := base (none after a bad base), and up to ``w + 10`` no
  register but x2 is written;
* ``take_sets_frame``, ``x2_holds_base`` and ``mscratch_takes_x2``: FRAME set
  and PFRAME clear after the take, x2 at the base, and ``mscratch`` holding
  the old x2 after an entry from U-mode;
* ``vector_fault_*`` and ``frame_fault_*``: after a vector fault in
  ``w + 3``, and after a frame fault, x2 and ``mscratch`` are back to their
  values before the entry and PFRAME holds FRAME from before it. The frame
  fault is a store access fault (``mcause`` 7) with the base or the refused
  doubleword's address in ``mtval``, taken in the first moving cycle after
  ``w + 10``;
* ``stacked_slots_held``, ``nothing_commits_before_frame_check``,
  ``no_entry_during_frame``, ``no_memory_issue_in_handler_start`` and
  ``frame_check_frozen``: the slots are held and no slot freezes a cycle from
  ``w`` to ``w + 10``, nothing commits before ``w + 11``, no load or store
  issues in ``w + 7`` or ``w + 8``, and nothing issues in ``w + 10``.
* ``handler_issues_in_seventh_cycle`` and
  ``memory_handler_issues_in_ninth_cycle``: after every take and chain the
  handler issues in ``w + 7``, unless the take stacked and the handler's
  first instruction is a load or store, which then issues in ``w + 9``.

The entry proof's own ``handler_issues_in_seventh_cycle`` (in
``ams_irq_entry_props``) has no such exception, since stacking is held off
there. After a stacked take a handler that starts with a store issues in
``w + 9`` by design (*Timing*, section *Stacked entry*), so the property
fails, and an induction step found exactly such a trace. The two stacking
tasks therefore delete that one property from the model after ``prep`` and
prove the form above instead, and the script checks that exactly one
property is deleted. The simulator's ``ams_irq_entry_checker`` already had
the exception.

Each doubleword is compared with the register file as it stands in its own
write cycle. Together with ``only_x2_written`` this shows that every
doubleword carries the value the take left, and the proof needs no copy of
fifteen registers. The state before the take is the CSRs' with a CSR write
of the take cycle applied, because WB may commit such a write in the cycle it
takes. The tracker reads it from the CSR file's write path (``written_en``,
``written_frame`` and the like), and SAVED from the controller's saved level
in ``w``.

A frame fault is expected after a bad base or a refused write even when a
vector fault ended the frame in ``w + 3``. The specification does not say
which of the two faults such an entry takes, and the sequencer takes both,
the vector fault in ``w + 3`` and the frame fault after ``w + 10``.

The proof needs helpers, which are asserted and proved with the rest:

* ``sequencer_saves_in_window``, ``sequencer_index_follows``,
  ``save_keeps_before`` and ``save_state_follows``: the sequencer writes a
  frame exactly in the ten cycles after a stacked take, its index names the
  doubleword due, and it holds the base, the next address, its stop and
  fault flags and what it saved before the take as the frame rules give
  them, while x2 and ``mscratch`` hold their new values and ``fcsr`` holds
  still;
* ``save_ex_empty``, ``save_mem_empty`` and ``save_wb_empty``: the take
  empties the pipeline, which stays empty until the handler's first issue
  of ``w + 7`` reaches each stage, and no peripheral access stalls the hart
  before ``w + 10``;
* ``restore_*``: while it reads a frame back, its ``mret`` waits alone in WB
  with FRAME set, nothing is behind it, the hart is not frozen and holds the
  slots, the divider is idle, and the index counts the cycles since the
  ``mret``'s first WB cycle. At index i, which runs from 1 to 11, DW i - 1
  has been requested and DW i - 2 registered, unless the reads stopped, and
  then the refused or bad doubleword is on its way at its own index. No read
  is in flight outside the reads;
* ``fault_*``: a frame fault waits in the sequencer's fault state with its
  ``mtval`` and the x2, ``mscratch`` and PFRAME it will restore, and no
  divide waits after WB then;
* ``not_halted_in_sequence``: the hart is not halted while the sequencer
  writes, reads or holds a fault, so no debugger write meets the restore of
  x2;
* ``system_without_rd``: no ``ecall``, ``ebreak``, ``mret`` or ``wfi`` in the
  pipeline writes a register.

Each of them closed one induction counterexample from an unreachable state,
but neither task closes yet, so they are not part of ``make formal`` (see
the results below).
Without the ``restore_*`` group the sequencer starts in its read state beside
a waiting peripheral access, and ``no_redirect_while_iterating`` fails.
Without the reads in flight it sits at index 11 with no DW9 registered, and
``restore_index_bound`` fails one cycle later. Without the ``save_*_empty``
group a stacked ``mret`` waits in WB during the frame writes, and the
sequencer leaves its write state for its read state.
Without the ``fault_*`` group a waiting frame fault restores values of its
own choosing. The tracker once kept FRAME from before the take and its stop
flag in flops of their own, and an induction step started each apart from
the state it copies, so that a waiting frame fault had the wrong PFRAME or
the address of a second refusal. Both are now read from that state. With
the helpers tied to the sequencer's state, the frame should
need no deeper trace than the entry, so the task keeps its depth of 9. At
depth 12 without the held-state helpers one induction step ran for more than
ten minutes.

The float latency proof holds stacking off as the entry proof does. Its
properties, written for the hart with stacking, also leave the sequencer's
register writes and a stacked ``mret``'s ``fcsr`` restore out of its write
and ``fflags`` rules, counts the frame check cycle as frozen, lets a stacked
``mret`` stay in WB past its third cycle, and drops what a frame fault
flushes from WB as it does for a slave refetch. Its simulator form in
``formal/sim/ams_fpu_latency_checker.sv`` has the same changes.

Results
~~~~~~~

These runs were made one task at a time with ``make -f formal/formal.mk``
on a machine shared with other jobs, not in a whole ``make formal``.

==============================  ===========================================
task                            result
==============================  ===========================================
``stack prove``                 base case passes at depth 9. The
                                induction step failed on
                                ``sequencer_saves_in_window``, then on
                                the entry proof's
                                ``handler_issues_in_seventh_cycle`` (a
                                true failure, see above) and then on
                                ``fault_keeps_entry_state``. In the last
                                run, with every change above, its final
                                step had no answer after 44
                                minutes and was stopped, so the task is
                                undecided.
``stack save``                  base case passes at depth 9. The induction
                                step failed on ``fault_keeps_entry_state``
                                and then on ``fault_tval_follows``. In the
                                last run its final step had no answer
                                after 47 minutes and was stopped, so
                                the task is undecided.
``core entry_prove``            with stacking held off, passes (depth 9)
``fpu_latency prove``           with stacking held off, passes (depth 6)
``stack cover``                 every cover point reached (take in cycle 47,
                                last frame write in 57, first commit in
                                58), 16 minutes, with the frame properties
                                as first written, before the helpers
``m005 invariant``, ``shadow``  with stacking held off, both pass
``m046 miter``                  passes by 1-induction (bitwuzla), about
                                a minute
==============================  ===========================================

We then tried both tasks with the multiply, divide and float results cut
free as in ``cover``, which only adds behaviour, so that a pass would hold
for the hart. None of these runs closed. Each was stopped at 20 minutes at
the latest, with at most two running at once on the shared machine.

==========================  =========  =====  ==============================
task                        solver     depth  result
==========================  =========  =====  ==============================
``save_cut_bitwuzla``       bitwuzla   9      base case passes in 72 s. The
                                              induction answered steps 8 to
                                              1 in 15 minutes, the last step
                                              had no answer at 20 minutes,
                                              so undecided.
``save_cut_bitwuzla_d6``    bitwuzla   6      base case passes. The
                                              induction failed after 5
                                              minutes on
                                              ``handler_issues_in_seventh_cycle``
                                              of ``ams_stack_props``, from a
                                              state we did not examine, so
                                              depth 6 is too short.
``save_cut_boolector``      boolector  9      base case passes in 89 s.
                                              Stopped after 8 minutes at
                                              induction step 4, behind the
                                              bitwuzla run at the same time.
``prove_cut_bitwuzla``      bitwuzla   9      base case passes in 79 s. The
                                              last induction step started
                                              after 12 minutes and had no
                                              answer at 20 minutes, so
                                              undecided.
==========================  =========  =====  ==============================

With bitwuzla every induction step but the last is answered within 15
minutes, and the last one, which starts from the widest set of states, stays
open. The frame tracker checks the PMP for all twenty words of
the frame in every cycle, with a function of its own beside the sequencer's
two ``ams_pmp`` units, as the restore tracker did before ``prove_pmp_shared``
(see *Stacked mret*). We tried the same cure. ``formal/stack/stack_frame_pmp.sby``
(``equal``) binds ``formal/stack/ams_stack_frame_pmp_equal_props.sv`` into
the frame tracker alone and states that its result for a write due on a good
base equals two ``ams_pmp`` units set up as the sequencer's for a store, and
``stack save_pmp_shared`` cuts that result free and takes it from the
sequencer's units through ``formal/stack/ams_stack_frame_pmp_shared_env.sv``,
under the same rule of exactly equal inputs.

``stack save_pmp_shared`` (bitwuzla, depth 9, with the cuts above) passed,
base case and induction, in 11 minutes. That pass counts only together with
``stack_frame_pmp equal``, which does not close yet. Its base case passes in
12 s, but its induction step had no answer after 11 minutes with bitwuzla and
was stopped. The frame tracker picks one of twenty results by the age of the
take, so the solver has to show that the picked result equals the check of
the picked address, which is much harder than the restore tracker's single
check. A form of the equality that compares each of the twenty words with an
``ams_pmp`` unit of its own had no answer in either step after 10 minutes in a
scratch copy, and PDR (abc) on the task as it stands had no answer after 5
minutes. Until the equality closes, ``stack save`` stays
undecided. ``stack prove`` was not run with the PMP taken from the sequencer.

All 24 stacking programs ran with the checker of this section, helpers
included, and pass, as do ``fp_irq_divide``, ``fp_timing``,
``irq_slot_hold`` and ``irq_chain``. ``stack_chain`` has a handler that
starts with a store after a stacked take, so it runs through
``memory_handler_issues_in_ninth_cycle``, and on a scratch copy where that
assertion expected the issue a cycle earlier it failed. The checker caught
mutants M043 and M044 (see *Test plan*, Mutants).

The assumption of ``stack save`` takes out every trace with a stacked
``mret`` in it, not only its reads. That task therefore says nothing about
the reads and the restore, a chain that ends a stacked ``mret``'s reads, a
take in the cycle after such an ``mret`` commits or takes its read fault,
or any stacked take later in a trace that has had a stacked ``mret``, for
example the second entry of a handler that returned through its frame. Its
helper ``no_frame_read`` (the sequencer never reads, and no read is in
flight) is asserted under the same assumption.

The reads and the restore of a stacked ``mret`` are not proved here, where
the helpers only tie the sequencer's read state to its ``mret``. They have
tasks of their own, with stacked takes held off (see *Stacked mret* below).
In simulation ``ams_stack_checker`` and ``ams_stack_restore_checker`` check
the reads, and the model's compare of every commit after the ``mret``
checks the restored registers and CSRs.

The simulator form, ``formal/sim/ams_stack_frame_checker.sv``, holds every
property and helper above under the same name as a concurrent assertion,
with the same tracker. ``dv/cov/cover.f`` binds it into every ``ams_core``,
so it runs in every top-level program, the checker hart's included.

The ``cover`` task of ``formal/stack/stack.sby`` shows that a stacked take
and its whole frame are reachable from reset. It uses the surroundings of
the interrupt entry cover with a program that also sets x2 to the top of
DTCM and ``mstack.EN`` before ``mstatus.MIE``. The multiply, divide and
float results are cut free, since the program uses none of them. The take
comes in cycle 47, the handler issues at its vector's address in cycle 54,
the tenth frame write is made in cycle 57 and the handler's first commit
follows in cycle 58. The task took 16 minutes on the shared machine, too long
for ``make formal``, so it runs on its own as ``make formal-stack-cover``.

Stacked mret
------------

An ``mret`` that finds FRAME set stays in WB from its first cycle ``m``,
reads DW k of the frame at ``x2`` in ``m + k``, writes the registers of DW k
in ``m + 2 + k`` and commits in ``m + 11``, where it also sets ``x2``,
``mepc``, ``fcsr`` and the fields of the status word (see *Interface
specification*, *Register stacking*, and *Timing*, *Stacked mret*). The tasks of
``formal/stack/stack_restore.sby`` prove this on the whole hart at the sizes
above. ``prove_pmp_off`` (``make formal-stack_restore-prove_pmp_off``) holds
every PMP entry off and closes, ``prove`` leaves the PMP free and does not
close, ``pmp_equal`` with ``prove_pmp_shared`` closes it with the PMP free
through a separate proof of the tracker's PMP check, and
``return_issue_pmp_off`` adds the return's issue.

The task binds ``formal/stack/ams_stack_restore_env.sv``, which assumes
that ``mstack.EN`` stays clear, so no take stacks. FRAME is left free. A
program may set it with a CSR write, and an ``mret`` then reads a frame that
the program stored. The DTCM lies outside ``ams_core``, so the word of each
read is a free input with any data and check bits, and the properties relate
what the hart writes to what it read.

The expected values come from ``formal/common/ams_stack_restore_track.sv``.
It takes ``m`` from WB (the ``mret`` at its commit point with FRAME set and
no chain, and no reads already under way) and works out each later cycle
from ``x2`` and ``mscratch`` in ``m``, the PMP registers and the words read.
Each read is checked with a PMP function of its own as a machine-mode load of
both words, and each word is corrected by a decoder of its own written from
the code's parity rows in ``ams_secded_pkg``. The tracker does not read the
sequencer. A read made in a cycle has its word on the DTCM data input in the
next cycle and is applied in the one after, so a refused read of DW k and an
uncorrectable DW k both fault in ``m + 2 + k``. A bad base counts as a
refused DW0.

The properties are:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - what it states
   * - ``first_read_when_due``, ``read_when_due``
     - the hart reads DTCM exactly when DW k is due in ``m + k`` (base
       good, both words allowed, no earlier refusal, no uncorrectable
       word in an earlier cycle, no chain) and makes no other DTCM access
       until the ``mret`` leaves WB
   * - ``read_is_load``, ``read_address``
     - every such access is a read of the word at ``x2 + 8k``
   * - ``chain_first_reads_nothing``
     - an ``mret`` that chains in ``m`` makes no DTCM access
   * - ``restore_registers``
     - in ``m + 2 + k`` (k = 1 to 8) both ports write the two registers
       of DW k with the corrected words, in either port order
   * - ``commit_writes_x2``
     - in ``m + 11`` the only write is ``x2`` := ``x2 + 80``, or
       ``mscratch`` when the frame's MPP is U
   * - ``nothing_else_written``
     - no other register write from ``m + 1`` until the ``mret`` leaves
       WB
   * - ``restore_*``
     - after the commit, ``mepc``, ``mstatus`` (MIE, MPIE, MPP, and MPRV
       cleared for a return to U), the privilege, the current and saved
       levels, FRAME, PFRAME and ``fcsr`` hold the fields of the
       corrected DW0 and DW9, with 01 and 10 taken as U, and ``x2`` and
       ``mscratch`` hold their exchange
   * - ``read_fault_*``
     - after a refused or uncorrectable DW k, the load access fault
       (``mcause`` 5, ``mtval`` base + 8k, ``mepc`` the ``mret``'s pc) in
       M-mode with MIE clear, FRAME 0 and PFRAME 1, and ``x2`` and
       ``mscratch`` unchanged
   * - ``read_fault_flags_ecc``
     - the hart flags an uncorrectable error in the fault cycle exactly
       when the fault comes from one, and the flop in ``ams_top`` makes
       it the pin's pulse in ``m + 3 + k``
   * - ``chain_keeps_*``
     - a chain during the reads leaves ``x2``, ``mscratch`` and FRAME as
       they were
   * - ``no_issue_during_reads``, ``no_commit_before_last_read``,
       ``mret_commits_after_last_read``
     - nothing issues from ``m + 1`` to ``m + 11``, nothing commits from
       ``m + 1`` to ``m + 10``, and the ``mret`` commits alone in ``m +
       11`` unless a fault or a chain came first
   * - ``return_issues_next``
     - the returning instruction issues in the first moving cycle after
       the commit, unless debug holds the issue there (a halt, or the
       halt after a single step) or a slave write into ITCM in an owed
       slot refetches it, as it refetches any instruction

The induction needs helpers, asserted and proved with the rest. The
``sequencer_*`` group ties the sequencer's state, index, base, address, stop
flag, read in flight, registered doubleword and DW0 to the tracker. The
``reads_*`` group states that during the reads the ``mret`` waits in WB
with FRAME set, nothing is behind it, no slot, stall, halt or divide meets
it, and ``x2``, ``mscratch`` and its pc hold still. The ``tracker_*``
group keeps the tracker's own state consistent, because an induction step
starts it in any state as well: its read in flight and its doubleword follow
the cycle while nothing has stopped the reads, a stop has its refused or bad
doubleword on the way, and the base check matches the base, a bad one having
stopped the reads. ``modes_legal`` keeps
the privilege, ``mstatus.MPP`` and ``dcsr.prv`` at M or U, because an
induction step otherwise starts in mode 10, in which an ``mret`` is legal
but no restore can return. ``system_without_rd`` is the stacked entry's
helper of the same name. The ``vector_*`` and ``entry_*`` helpers are
those of the interrupt entry proof on the vector read, which are enough to
show that no vector read is under way while an ``mret`` reads
(``reads_without_vector``). The entry proof's own properties are not bound,
because they close only at depth 9, and the restore task needs no more than
depth 5 without them. The divider and ``fdiv.s`` invariants of
``formal/common`` are bound as in the entry proof.
``return_fetched_by_commit`` and
``return_waits_in_id`` state that slot A of ID holds an instruction that
could issue in ``m + 11`` but for the hold of the reads, and still does in
every frozen cycle before the return's issue.

The return's issue rests on the fetch of the frame's ``mepc`` from ``m + 2``
on, which only a longer trace covers. We therefore prove it in a task of its
own, ``return_issue_pmp_off`` at depth 12, and leave it out of the other two,
whose reader gets ``STACK_RESTORE_NO_RETURN_ISSUE``.

With the PMP free, the induction spends its time on the PMP. The tracker's
PMP function and the hart's PMP checker are two different circuits over
sixteen free entries, and every step has to show that they agree on the
frame's addresses. With every entry off
(``formal/stack/ams_stack_restore_pmp_off_env.sv``, bound only in the
``pmp_off`` tasks) both allow every read, the same induction passes in 28
seconds, and a refused read is then proved only in its bad-base form. A
read refused by a locked entry is checked in simulation by the same
properties, in ``stack_frame_pmp``, and proved with the PMP free by the two
tasks ``pmp_equal`` and ``prove_pmp_shared`` described below.

Results
~~~~~~~

These runs were made one task at a time on a machine shared with other jobs.

==========================  ===========  =====  ==========================  ========
task                        method       depth  result                      time
==========================  ===========  =====  ==========================  ========
``prove_pmp_off``           k-induction  5      pass                        80 s
``prove``                   k-induction  5      base case passes, the       stopped
                                                induction step was still    after 13
                                                undecided when stopped,     minutes
                                                so not closed
``return_issue_pmp_off``    k-induction  12     pass (bitwuzla)             about 4 min
``pmp_equal``               k-induction  2      pass (bitwuzla)             17 s
``prove_pmp_shared``        k-induction  5      pass                        74 s
==========================  ===========  =====  ==========================  ========

``return_issue_pmp_off`` runs on bitwuzla, because on release 1.4's RTL its
induction step had no answer from yices after 75 minutes.

``make formal`` runs the two ``pmp_off`` tasks. ``prove`` stays out of it
and runs on its own as ``make formal-stack_restore-prove``, and so do
``pmp_equal`` and ``prove_pmp_shared``.

The PMP-free reads are closed in two tasks, which count only together.
``pmp_equal`` binds ``formal/stack/ams_stack_pmp_equal_props.sv`` into the
tracker alone, starts it from reset with every input free and proves that
its read check (``allowed``) equals the base check and the results of two
``ams_pmp`` units that check the doubleword's low and high word as a
machine-mode word read, the way the frame sequencer's two units do. Since
the inputs are free there, this holds in every state the tracker reaches
inside the hart. ``prove_pmp_shared`` is ``prove`` with ``allowed`` cut free
after ``prep``. ``formal/stack/ams_stack_restore_pmp_shared_env.sv`` then
assumes that it equals the base check and the results of the sequencer's
two units, but only in cycles where those units have exactly the inputs of
the proved pair: the PMP registers the tracker sees, the tracker's
doubleword address with word 0 or 1, M-mode, a word size and a read. In
every trace of the hart the tracker's own value meets that assumption, by
``pmp_equal``, and in every other cycle the result stays free. The cut model
therefore has every trace of the hart and more, so its pass holds for
``prove``. The assumption cannot empty the model either, because it only
restricts a free value. The induction then sees one PMP circuit in place of
two. Because the tracker's function is written from the privileged
specification, ``pmp_equal`` also checks ``ams_pmp`` for machine-mode reads.

With yices, ``pmp_equal`` had no answer in either step after 4 minutes and
was stopped. To see both tasks fail, we ran them on scratch copies. A
tracker that takes the permission from the W bit, and one in which the last
matching entry decides, each failed ``allowed_equals_hart_pmp`` in the base
case, and so did an ``ams_pmp`` that lets M-mode pass a locked entry.
With the sequencer's high-word unit checking the low word,
``prove_pmp_shared`` no longer passed. Its base case still passed at depth
5, and the induction failed on ``read_when_due``.

With both tasks passing, the stacked mret's reads are proved with the PMP
free. ``prove`` is kept as it was, for a later solver to try.

An earlier form of ``prove`` at depth 9, with the entry proof's properties
bound, was stopped undecided after 25 minutes in the same way.

To see that the proof can fail, we made the commit's ``x2`` 8 bytes short
(``frame_top`` in ``ams_stack``) in a scratch copy of the RTL, and the
induction of ``prove_pmp_off`` failed on ``commit_writes_x2``.

The simulator form, ``formal/sim/ams_stack_restore_checker.sv``, holds the
same properties and helpers under the same names as concurrent assertions,
with the same tracker, and ``dv/cov/cover.f`` binds it into every
``ams_core``. Stacked takes run in simulation as well and use the sequencer's
base and stop flag, so the checker compares those two and the sequencer's
state only inside the window of an ``mret``, and it leaves out
``sequencer_no_entry_state``.

With the checker in its final form, ``stack_mret_sweep``,
``stack_frame_ecc``, ``stack_chain`` and ``stack_hs2_return_fault`` pass,
and so did ten more stacking programs (``stack_frame_pmp`` among them) one
change earlier, before the return's exemptions for a slave write and a
debug hold. An earlier form, without the ``tracker_*``, vector and return
helpers, passed in all 24 stacking programs and in the 52 programs of the
debug, reset, interrupt and PMP groups. With ``data_q.data[63:32]`` of DW5
flipped in bit 0 on a scratch copy of the RTL, ``stack_mret_sweep`` stopped
on ``restore_registers``.

Float op latency
----------------

The FPU (``ams_fpu``) sits beside the back end. A float op issues in cycle
``c``, is in EX in ``c + 1``, MEM in ``c + 2`` and WB in ``c + 3``, where rd
is written through the port of the op's pipe and its flags are ORed into
``fflags``. ``fdiv.s`` and ``fsqrt.s`` start the iterative unit from EX and
commit through pipe 0's port in ``c + 18``, as a divide does. All these
counts are in cycles in which the hart moves, so a slot cycle or a peripheral
hold (``hart_freeze`` in ``ams_core``) adds nothing to them.
``formal/fpu/fpu_latency.sby`` proves the timing on the whole hart at the
small sizes, with the surroundings of the interrupt entry proof, by
k-induction at depth 6.

The property module ``formal/fpu/ams_fpu_latency_props.sv`` is bound into
``ams_core``. It keeps a record of the float op issued in each of the last
three moving cycles (its pipe, slot, rd, an exception from ID and whether it
was flushed), and one record of the last ``fdiv.s``, ``fsqrt.s`` or integer
divide with its age in moving cycles. A record is marked flushed by the
events that the timing page names, by age:

=====  ====================  =============================================
age    stage                 flushed by
=====  ====================  =============================================
0      issue                 an EX or WB redirect in the same cycle
1      EX                    a WB redirect, or an EX redirect when the op
                             is the younger of its pair
2      MEM                   a WB redirect
3      WB                    a slave refetch, or a WB redirect when the op
                             is the younger of its pair
4-17   waiting (divides)     a WB redirect
18     commit (divides)      a slave refetch
=====  ====================  =============================================

In WB the younger op of a pair may still commit under a WB redirect (an
interrupt taken with it, for example), and an interrupt taken together with a
slave refetch lets a finishing divide commit. In those two cases the proof
takes the back end's own retire bit (``pipe_retire``, ``div_commit``) as the
outcome and checks the write and the flags against it. Every other case is
decided by the records alone. The assertions are:

* a pipelined op that is not flushed and has no exception retires in its WB
  cycle (``commits_in_third_cycle``), writes rd through its pipe's port with
  the FPU's result while the FPU's WB valid is high (``commit_writes_rd``,
  ``commit_write_address``, ``commit_write_data``, ``commit_with_fpu_result``),
  and a flushed or excepting one neither retires nor writes
  (``flushed_op_never_commits``);
* an ``fdiv.s`` or ``fsqrt.s`` that is not flushed commits in its 18th moving
  cycle with the unit done and writes rd with its result through port 0
  (``iter_commits_in_cycle_18``, ``iter_done_in_cycle_18``,
  ``iter_writes_rd``, ``iter_write_address``, ``iter_write_data``), and nothing
  issues before that (``nothing_issues_behind_iter``);
* outside debug mode, where the debugger writes registers through port 0, a
  write port writes only for a group issued three moving cycles earlier or a
  finishing divide, and never in a frozen cycle (``write_accounted``);
* ``fflags`` after every cycle equals ``fflags`` before it ORed with the flags
  of the ops that commit in it (``fflags_from_commits``), except after a cycle
  with a CSR write of ``fflags`` or ``fcsr`` in WB or in debug mode.

A write to x0 is checked as no write at all, since the decoder clears its
``rd_en``. The records stand still while a ``wfi`` waits in WB, because the
stages hold then, and ``nothing_in_flight_during_wfi`` shows that no live
float op or divide is in flight in such a cycle, so the count is the same.

The FPU's datapath is cut out. The sby script makes ``result_wb_o``,
``flags_wb_o``, ``iter_result_o`` and ``iter_flags_o`` of ``u_fpu`` cut points
(``cutpoint``), which drives each of them from a free value in every cycle,
and the datapath behind them is then unused and removed. The unit's control
stays as it is: the valid flops of MEM and WB and the iterative unit's state,
count, abort and done. So the proof holds for any operands and any results,
and it shows that the back end writes what the FPU offers in the op's WB
cycle. That the value offered there belongs to the op is left to the FPU's
own stage registers, which load on the same valid, and to its unit test.

Induction needs helpers, all asserted:

* in ``ams_fpu_latency_props``, every float op in EX, MEM and WB has a live
  record of the matching age, pipe, slot and rd, every live record has its op
  in that stage, a flushed record's stage is empty, a live op in MEM or WB has
  the FPU's valid bit of that stage, every valid stage entry was issued into
  its pipe at that age, the younger op of a pair has its older one beside it,
  no float op is younger than a live divide, and the divide record tracks the
  divide in EX, MEM, WB or the waiting register with the unit's count equal
  to its age less 2;
* in ``formal/common/ams_fpu_iter_props.sv``, bound into ``ams_core`` and also
  used by the interrupt entry proof, the invariants of ``fdiv.s`` and
  ``fsqrt.s`` that match those of the integer divider: the unit is busy only
  for an op in MEM, WB or waiting, counts 0 in MEM and 1 in WB, at most one of
  the two iterative units is busy, an iterative op never traps past ID and is
  the younger of its pair, nothing sits behind it in the pipeline, a stage
  holds at most one float op, the waiting register holds only iterative ops,
  and nothing waits and nothing iterates while the hart is halted.

The ``cover`` task reaches, from reset, a float op that commits with flags
set, one committing as the younger of its pair, a flushed one in its WB
cycle, and an ``fdiv.s`` or ``fsqrt.s`` that commits.

Simulator form
~~~~~~~~~~~~~~

``formal/sim/ams_fpu_latency_checker.sv`` states the commit rules as
concurrent assertions, with goto repetition (``moving_i[->1]``) for the
moving cycles and local variables for rd and the pipe, and keeps the same
records for the flags, the write ports and the issue hold. It is bound into
``ams_core`` by ``formal/sim/ams_fpu_latency_bind.sv``.

``tb_fpu_latency_sva`` runs the hart on a random program of 2048 words in
ITCM, with correct check bits: 49 in 100 instructions are float ops (four
of them ``fdiv.s`` or ``fsqrt.s``), the rest ALU ops, short forward branches,
loads and stores into DTCM (half of the loads misaligned, so that they trap
with a float op beside them), multiplies, divides and writes and reads of
``fflags``, ``frm`` and ``fcsr``. The trap handler steps over the trapping
instruction. DTCM answers with random data, and a burst of one to three slot
cycles, which freeze the hart, starts in about 6 of 100 cycles. The run fails if an
assertion fires or if fewer than one in 2000 cycles saw each of these: a
committed float op, one flushed before WB, one flushed in WB, a committed
``fdiv.s`` or ``fsqrt.s`` and a frozen cycle with a float op in flight.
Seed 1 sees 3137 committed float ops, 1216 flushed before WB and 51 in WB,
293 committed ``fdiv.s`` and ``fsqrt.s`` and 984 frozen cycles with a float
op in flight.

The testbench's file list also binds the checker into both harts of the
top-level runs. It did not fire in any of the 81 programs of the ``fp``,
``debug``, ``irq``, ``dma`` and ``periph`` groups, which is where halts,
interrupts, slave writes and peripheral holds meet float ops. The other
groups were not run with it.

Planted faults
~~~~~~~~~~~~~~

``make formal-fpu-faults`` plants each fault in a copy of the tree with
``formal/fpu/plant_fault.sh``, which edits one line of the RTL and fails if
it does not find the line. Each fault must end its task of
``formal/fpu/fpu_latency_fault.sby`` (a bounded check to 10 cycles from
reset) in a failed assertion, and must
stop ``tb_fpu_latency_sva`` at seed 1 on an assertion of the float latency
checker.

.. list-table::
   :header-rows: 1
   :widths: 16 34 25 25

   * - fault
     - what is changed
     - failed in the proof
     - failed in the simulator
   * - ``late_valid``
     - the FPU's WB valid comes from one more flop, a moving cycle late
     - ``live_ops_in_fpu`` (the helper that a live op in WB sees the FPU's WB
       valid), in cycle 8
     - ``commits_in_third_cycle``, and the FPU's and the back end's own
       checkers
   * - ``flushed_flags``
     - ``ams_wb_commit`` ORs in the flags of every float op in WB, retired
       or not
     - ``fflags_from_commits``, in cycle 9
     - the ``fflags`` assertion only

Both are caught by both forms, in 230 seconds for the whole target. The
bounded check stops at its first failed assertion, so for ``late_valid`` it
names the helper and not ``commit_with_fpu_result``, which states the same
rule at the commit.
To see that the ``fdiv.s`` and ``fsqrt.s`` rule can fail in simulation as
well, we let the iterative unit finish a cycle early on a scratch copy, and
``iter_commits_in_cycle_18`` fired in ``tb_fpu_latency_sva``.

Delayed lockstep
----------------

``ams_lockstep_props`` is bound into ``ams_lockstep`` and sees only the unit's
ports. Its reference compare, ``formal/lockstep/ams_lockstep_shadow.sv``, is
written from *Delayed lockstep* in the interface specification and shares no
code with the unit. The valid conditions of the groups are written again in
``ams_lockstep_ref_pkg``. The shadow keeps the main hart's output of two cycles
before, pairs it with the checker hart's output of the current cycle, masks
both with the main side's valid conditions and registers one bit per group.
That is the compare of the next cycle, which sets the flags one cycle later, so
a difference between the main output of cycle ``t`` and the checker output of
cycle ``t + 2`` is expected in the flags from cycle ``t + 4``. The checker
side of that pair is the blocked value (every bit zero but ``havereset``)
when ``hart_block_i`` was high in cycle ``t``, or when ``hart_rst_ni`` was
low in cycle ``t`` or ``t + 1``, since the checker hart's reset then clears the
checker-side register. ``hart_block_i`` is free in the proofs, so the block
and the reset each act alone. A clear empties
the expected flags except for the groups of the compare at its own edge. The
shadow also walks the inverted bit of the self-test through every group and
predicts ``test_fail_o``.

A pair counts only when its main output comes from the first cycle out of
reset or later, so the first flag can rise four cycles after that cycle (the
cycle that begins at edge 6 in the example of *System reset*). A test compare
sets the flags from the first cycle of a test whether or not the compare is
armed yet, because the test inverts a bit on top of data that the compare
takes as equal.

The properties come in two kinds. The exact ones (``groups_exact``,
``error_exact`` and ``test_fail_exact``) compare an output with the shadow in
every cycle. The
others each state one rule of the specification against last cycle's compare,
so that a failing trace names the rule:

==============================  ================================================
assertion                       rule
==============================  ================================================
``groups_four_after_``          a compared difference outside a test sets its
``difference`` (and error)      group and the error in cycle ``t + 4``
``groups_need_cause`` (and      a flag is high only if it was high without a
``error_needs_cause``)          clear, or last cycle's compare found a
                                difference or was a test compare
``groups_sticky``,              a flag stays high until a clear
``error_sticky``
``groups_cleared``,             a clear empties every group that its own
``error_cleared``               compare does not set
``quiet_until_armed``           no flag in the first four cycles out of reset
                                unless a test compare came first
``checker_reset_two_late``      ``checker_rst_no`` is ``hart_rst_ni`` of two
                                cycles before, low in reset and in the two
                                cycles after it
``checker_inputs_two_late``     ``checker_in_o`` is ``main_in_i`` of two cycles
                                before, from the third cycle after the release
``test_fail_cleared_at_start``  ``test_fail_o`` is low in the cycle after a
                                rising edge of ``test_i``
``test_fail_sticky``            it stays high until the next start or reset
``test_fail_set``               a test compare with a group that found no
                                difference, or the last compare of a test with
                                its walk incomplete, sets it
``test_fail_needs_cause``       it rises only for one of these
``test_fail_exact``             it equals the shadow's prediction
==============================  ================================================

The last three depend on the walk's position and length and can be switched
off by the parameter ``WALK_RESULT`` of the property module.

Tasks and results
~~~~~~~~~~~~~~~~~

``formal/lockstep/lockstep.sby`` has six tasks, and ``make formal`` runs the
first four. Reset may come back in any cycle after the first in those four.
The unit's 741 compared output bits and 666 input bits are all free in
``detect``. The self-test tasks read the unit
through ``ams_lockstep_narrow``, which ties every output bit on both sides
low except a chosen set and leaves the input delay line idle. The tied flops
are removed before the proof, which leaves 197 flops, the property module's
included, with equal streams.

==============  ===========================  ===============  ===============  ======
task            compared output bits free    self-test        method           result
==============  ===========================  ===============  ===============  ======
``detect``      all 741                      held low         k-induction,     pass
                                                              depth 6
``selftest``    none (equal streams)         free             abc ``pdr``      pass
``walk_bmc``    none (equal streams)         free             24 cycles        pass
``narrow_bmc``  38: the 25 always-compared   free             12 cycles        pass
                bits and bits 0 and 1 of
                every group
``walk_347``    none (equal streams)         347 cycles from  352 cycles       pass
                                             cycle 1
``walk_348``    none (equal streams)         348 cycles from  353 cycles       pass
                                             cycle 1
==============  ===========================  ===============  ===============  ======

``detect`` proves every assertion at full width from every reachable state
while the self-test is held low, ``test_fail_exact`` included, so the
test result never rises without a test. ``selftest`` proves all assertions
but the three walk rules with the self-test free, also unbounded: a test
compare sets every group and the error, a clear during a test has no lasting
effect, a reset stops a test, and ``test_fail_o`` is cleared at a start and
held until the next one. The walk rules need the shadow's walk count tied to
the unit's own, which the prover did not find. abc ``pdr`` proved the other
assertions of the task and had not closed these three after 15 minutes, so
they are checked to a bound. ``walk_bmc``
covers tests of up to about 20 cycles from reset, which must fail because
they end before the 348 compares of a complete walk. ``narrow_bmc`` lets a
genuine difference cancel the inverted bit at positions 0 and 1 of every
group and at every position of the status group, and checks that the test
then fails in cycle ``s + k + 2``.

A complete walk is far beyond those bounds. ``walk_347`` and ``walk_348`` fix
one test that starts in the first cycle out of reset and lasts one cycle less
than a complete walk or exactly a complete walk, with no clear and no second
reset, and check every assertion to two cycles past its end. The first test
must fail and the second must pass, with every flag set. Both pass and take
over four minutes each (254 and 250 seconds on their own). They are not part
of ``make formal``: with them, CI took 33 minutes on a clean machine that
installed its packages first, past its half hour, so ``make
formal-lockstep-walk`` runs the two on their own, before a release. The simulator form checks
these lengths too, among tests of every length.

Simulator form
~~~~~~~~~~~~~~

``formal/sim/ams_lockstep_compare_checker.sv`` states the same rules as
concurrent assertions, with ``$past`` and ``##2`` in place of the registered
history, and uses the same shadow for the valid masks and the walk. It adds
``clear_loses_to_difference``, ``error_is_any_group`` and
``procedure_passes``: after at least 352 cycles of test with no cancelled
inversion, the error and every group are high and ``test_fail_o`` is low two
cycles after the last cycle of the test.

``tb_lockstep_sva`` drives random outputs on the main side and gives the
checker side the same outputs two cycles later. Under a low valid the payload
is replaced by random bits. In 3 cycles of 100 one always-compared bit is
flipped on the checker side, and in 5 more one payload bit, which the main
side's valid may or may not mask. A third of the compared flips get a clear
at the edge that takes them into the flags. A test starts about once in 1500
cycles. It lasts at least 352 cycles, or 347, 348 or 349 in turn (around the
end of the walk), or a random shorter time, each in a third of the tests. A
core reset comes about once in 400 cycles, most of them with the block as the
chip drives it and a quarter without, the block also comes alone, and behind
the block the checker side is random. A system reset, asserted inside a cycle,
comes about once in 3000. The run fails
if any assertion fails or if any kind of event, a full test that passes
included, did not happen at least once in 20000 cycles.

The counts of the three seeds of ``make formal-sva``:

=========================================================  ==========  ==========  ==========
count in 20000 cycles                                      seed 1      seed 2      seed 3
=========================================================  ==========  ==========  ==========
always-compared bits flipped                               601         575         599
payload flips compared                                     429         425         415
payload flips masked by a low valid                        563         578         545
cycles of an armed compare with a difference               1093        1039        1063
clears at a difference's edge                              316         353         327
tests full, at the walk's end, short                       7, 2, 4     3, 4, 6     3, 4, 2
tests failed, tests passed                                 9, 4        10, 2       7, 2
system resets                                              5           12          5
core resets with the block, without                        27, 13      42, 9       38, 11
blocks without a reset                                     61          49          54
blocked cycles with a checker side off the blocked values  268         289         305
rises of the error                                         241         256         244
=========================================================  ==========  ==========  ==========

Each seed runs in under a second, and all three pass.

Planted faults
~~~~~~~~~~~~~~

``make formal-lockstep-faults`` shows that the properties can fail. For each
fault it copies the tree into the build folder, where
``formal/lockstep/plant_fault.sh`` renames the unit and lets
``formal/lockstep/ams_lockstep_fault.sv`` take its name. The wrapper breaks
the unit at its ports. Each fault must end the matching task of
``formal/lockstep/lockstep_fault.sby`` (a bounded check to 8 cycles) in a
failed assertion and stop the simulator run on an assertion of the checker.
All eight are caught by both, in 35 seconds for the whole target.

.. list-table::
   :header-rows: 1
   :widths: 14 36 25 25

   * - fault
     - what the wrapper does
     - failed in the proof
     - failed most often in the simulator
   * - ``late``
     - flags and error one flop later (``t + 5``)
     - ``*_four_after_difference``, ``*_exact``
     - ``group_needs_cause``, ``outputs_exact``
   * - ``pairing``
     - checker output one flop later, so the compare pairs it with the
       wrong main output
     - ``*_four_after_difference``, ``*_exact``
     - ``outputs_exact``, ``group_needs_cause``
   * - ``unmasked``
     - peripheral valid forced high on both sides, so its payload is
       compared without it
     - ``*_four_after_difference``, ``*_exact``
     - ``outputs_exact``, ``group_needs_cause``
   * - ``clear_wins``
     - a clear also empties the flags that the compare at its edge sets
     - ``*_four_after_difference``, ``*_exact``
     - ``outputs_exact``, ``*_four_after_difference``,
       ``clear_loses_to_difference``
   * - ``test_pass``
     - ``test_fail_o`` tied low
     - ``test_fail_set``, ``test_fail_exact``
     - ``outputs_exact``, ``test_fail_on_missed_group``,
       ``test_fail_on_short_walk``
   * - ``inputs_early``
     - input delay line one flop short
     - ``checker_inputs_two_late``
     - ``checker_inputs_two_late``
   * - ``reset_early``
     - checker hart reset one flop short
     - ``checker_reset_two_late``
     - ``checker_reset_two_late``
   * - ``block_late``
     - the unit sees ``hart_block_i`` one flop late
     - ``error_exact``, ``*_four_after_difference``
     - ``outputs_exact``

The faults sit outside the unit because the properties are written from the
specification without reading the unit's body. A wrapper cannot make the
flags rise earlier than the unit does, so there is no fault with flags at
``t + 3``. Such a fault would meet ``groups_need_cause`` and
``quiet_until_armed`` first, and ``pairing`` shows the former failing.

Open points
~~~~~~~~~~~

The interface specification says that ``rst_ni`` resets both delay lines.
The unit's input delay line is not cleared by it, and ``checker_in_o`` can
differ from zero during the reset and in the two cycles after it. The checker hart is held in
reset over those cycles, so nothing it does depends on them, and
``checker_inputs_two_late`` checks the line only from the third cycle after
the release. Either the page or the unit should change so that they agree.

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
back end, in 8 seconds (the ``invariant`` task in 12). Every input is free except the busy and done of the
FPU's iterative unit, which follow the model described below. To see that it
can fail, we dropped the MEM term from the shadow's abort on a scratch copy,
and the task failed.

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

``fdiv.s`` and ``fsqrt.s`` share the waiting register, the issue hold and the
abort with the integer divide, and a done from the FPU's iterative unit
completes whatever waits there. The unit itself sits in ``ams_core``, so at
the back end's top ``fpu_iter_busy_i`` and ``fpu_iter_done_i`` would be free.
Both tasks then fail induction (``no_redirect_while_iterating`` and
``iterating_has_divide``). In both counterexamples an integer divide waits
after WB with the divider iterating, and the unit, never started, reports
done. The waiting divide then commits early. In the ``invariant`` task its WB
redirect leaves the divider iterating without an abort, and in the ``shadow``
task the divider finishes with no divide left to take its result.

Both tasks therefore bind ``formal/mutant/ams_backend_fpu_env.sv`` into
``ams_backend``. It keeps the state and step count of the unit as
``ams_fpu_divsqrt`` does, moving only in enabled cycles: a start that is not
aborted begins the iteration at step 0, step 15 is followed by the done
cycle, and an abort returns it to idle. These are assumptions of both tasks:

* ``iter_busy``: ``fpu_iter_busy_i`` is high exactly while the model
  is not idle, which is from the cycle after a start up to and including the
  done cycle;
* ``iter_done``: ``fpu_iter_done_i`` is high exactly in the done cycle, the
  17th enabled cycle after a start that was not aborted.

The result and flags of the unit stay free. Each assumption only ties a free
input to the model's state, so it can be met in every state and cuts no trace
short. The real unit is held to the same timing in every simulation by
``ams_fpu_divsqrt_checker``, which ``rtl/ams_sim.f`` binds into it. The
environment also instantiates ``ams_fpu_iter_props`` on the model's state, so
the invariants of ``fdiv.s`` and ``fsqrt.s`` listed under *Float op latency*
are proved here too, as helpers. Among them is ``one_unit_busy``, which says
that at most one of the two units is busy.

With the environment in place, the ``invariant`` task still fails its
induction step on scratch copies of the RTL with either of two faults. If the
abort ignores a WB redirect with a divide in MEM, it fails on
``no_redirect_while_iterating``, and if the issue hold ignores a waiting
``fdiv.s``, it fails on ``waiting_iter_alone``.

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
fetch, ``warm``            the calm back end, BTIC entries and round-robin
                           pointer free out of reset under the line
                           assumption, fills empty, byte, encoding and
                           freshness checks off
BTIC                       the unit alone, every input free
interrupt, controller      the controller alone at 8 sources
interrupt, hart            ``ams_core`` whole at the small sizes, its
                           surroundings narrowed as under *Interrupt entry*,
                           TCM read data free. The cover task also fixes the
                           ITCM program and starts flops without reset at zero.
float op latency           ``ams_core`` at the small sizes with the
                           surroundings of the interrupt entry proof. The
                           FPU's ``result_wb_o``, ``flags_wb_o``,
                           ``iter_result_o`` and ``iter_flags_o`` are cut
                           points (free in every cycle), which removes the
                           datapath behind them. Its valid flops and the
                           divide unit's state, count, abort and done stay.
M005                       ``ams_backend`` whole with a second divider bound
                           in, every input free but the busy and done of the
                           FPU's iterative unit, which follow a model of it
lockstep, ``detect``       the unit alone at full width, self-test held low
lockstep, self-test tasks  ``formal/lockstep/ams_lockstep_narrow.sv``: compared
                           outputs tied low but for none or 38 bits, inputs
                           tied low
=========================  ===================================================

Files
-----

================================  ==============================================
file                              contents
================================  ==============================================
``formal/formal.mk``              ``make formal`` and one target per proof task
``formal/common/``                reset start, free RAM, SECDED and BTIC stand-ins,
                                  reader workaround, divider invariants of the
                                  back end, ``fdiv.s`` and ``fsqrt.s``
                                  invariants of the hart, rule of a BTIC line,
                                  frame layout and the stacked entry's rules
``formal/tcm/``                   TCM property modules, binds, file list, tasks
``formal/fetch/``                 fetch harness, file lists, tasks
``formal/btic/``                  BTIC property module, bind, file list, tasks
``formal/irq/``                   interrupt property modules, hart
                                  surroundings, binds, file lists, tasks
``formal/stack/``                 stacked entry property module, its binds,
                                  fixed program of the cover task, the
                                  surroundings without a stacked ``mret``,
                                  file lists, tasks
``formal/fpu/``                   float latency property module, bind, file
                                  list, tasks, planted faults
``formal/mutant/``                shadow divider of mutant M005, FPU
                                  surroundings of the back end, their binds,
                                  row check, file lists and tasks
``formal/lockstep/``              lockstep reference compare, property module,
                                  bind, narrowing wrapper, planted faults,
                                  file lists and tasks
``formal/sim/``                   simulator checkers, binds, file lists and
                                  the lockstep and float latency testbenches
================================  ==============================================
