Formal proofs
=============

We prove a few properties of the design with SymbiYosys at small sizes, where
simulation finds bugs least easily: exclusive ownership of the TCMs, program
order through the fetch unit, freshness of the BTIC after a flush and the
latency of an interrupt request. Every property exists twice. The prover reads
immediate assertions in a property module bound into the unit, and the
simulator reads the same rule as a concurrent assertion, either in the unit's
own bound checker or in a checker under ``formal/sim``.

``make formal`` runs every proof and the simulations of the extra checkers, and
fails on any failed, undecided or unreached result and on a missing tool.
``make -j2 formal`` runs two tasks at a time and took 10 minutes here, on a
machine shared with other jobs. ``formal/formal.mk`` can also be run on its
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
"Unbounded" means the property holds in every reachable state (abc ``pdr``).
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
   * - interrupt request on flops in cycle 2, synchronizer of two cycles
     - ``request_in_cycle_two``, ``sync_two_cycles``,
       ``level_pending_follows_pin``, ``request_above_level``
     - same names in ``ams_irq_latency_checker``
     - unbounded
     - pass

Times of one ``make -j2 formal`` run, in seconds of wall clock:

=============================  ====  ===============================  ====
task                           time  task                             time
=============================  ====  ===============================  ====
``fetch_order miss_bmc``       330   ``fetch_order miss_cover``       19
``fetch_order btic_bmc``       186   ``fetch_order btic_cover``       59
``fetch_order calm_bmc``       186   ``fetch_order calm_cover``       18
``fetch_order calm_btic_bmc``  334   ``fetch_order calm_btic_cover``  52
``tcm itcm``                   1     ``tcm dtcm``                     1
``btic prove``                 10    ``btic cover``                   9
``irq prove``                  2     ``irq cover``                    1
=============================  ====  ===============================  ====

The fetch, BTIC and interrupt proofs each have a cover task next to them,
and the target fails if a cover is not reached, so a proof cannot pass by
assuming its traces away. The TCM proofs have none, because every grant comes
after the 4096 cycles of the initializer. To see that the properties can fail,
we ran the TCM, BTIC and interrupt proofs once each on a scratch copy of the
RTL with a one-line fault (an initializer that ends a cycle early, a slave
flush that leaves the BTIC entries valid, a level compare off by one), and
each run failed.

The simulator forms of the TCM properties run in ``make test-tcm`` with the
existing checkers. The others run in ``make formal``: ``tb_fetch`` and
``tb_fetch_small`` (the fetch unit testbench, 20000 cycles, seed 1) with
``formal/sim/fetch_props_sim.f``, and ``tb_irq`` and ``tb_irq_small`` with
``formal/sim/irq_props_sim.f``. All four pass.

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
offered. We therefore narrow the free data, and the bounds are what fits the
time limit:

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

The interrupt controller is proved alone at 8 sources. We record the input
pins two cycles back and prove that the synchronizer output equals them, that
a level source's pending bit follows it, and that the best enabled pending
priority above the threshold and the level in cycle 0 is on ``req_o`` and
``req_prio_o`` in cycle 2, unless an entry, an ``mret``, an exception or a
controller CSR write empties the tree in cycle 0 or 1.

The rest of the 10-cycle entry lies in the hart: the take in WB in cycle 2,
the vector read in cycles 3 to 5 and the handler's issue in cycle 9, seven
cycles after the take. ``formal/irq/ams_irq_entry_props.sv`` holds it in the
prover's form, bound into ``ams_core`` on the same signals as
``ams_irq_entry_checker``, which holds it as concurrent assertions. The tasks
of ``formal/irq/core.sby`` read and elaborate the whole hart at the small
sizes, but they are not run and not part of ``make formal``. A bounded check
from reset would have to boot the hart, enable the interrupt and reach WB
with it, far past the 9 cycles that the fetch unit alone allows, and the
checker has no induction helpers yet.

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
interrupt                  the controller alone at 8 sources
=========================  ===================================================

Files
-----

================================  ==============================================
file                              contents
================================  ==============================================
``formal/formal.mk``              ``make formal`` and one target per proof task
``formal/common/``                reset start, free RAM, SECDED and BTIC stand-ins,
                                  reader workaround
``formal/tcm/``                   TCM property modules, binds, file list, tasks
``formal/fetch/``                 fetch harness, file lists, tasks
``formal/btic/``                  BTIC property module, bind, file list, tasks
``formal/irq/``                   interrupt property module, bind, file list,
                                  tasks
``formal/sim/``                   simulator checkers, binds and file lists
================================  ==============================================
