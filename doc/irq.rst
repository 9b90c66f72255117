Interrupt controller
====================

``ams_irq`` takes up to 64 synchronized interrupt lines, keeps a pending bit,
an enable, a trigger mode and a 4-bit priority for each of them, and offers the
back end one request at a time: the highest-priority enabled pending source
that lies above both the threshold and the current level. The back end takes
the request at WB, and from then on the controller raises the current level to
the source's priority and remembers the level it interrupted. Everything the
software sees lives in custom machine CSRs at 0xBC0 to 0xBD7, and every answer
the controller gives comes a fixed number of cycles after the state it depends
on, whatever the sources and priorities are.

The number of sources is the parameter ``NUM_IRQ`` (64, and 8 in the formal
proofs), a multiple of 8. The CSR layout is the same at every size. Bits and
fields of sources that do not exist read 0 and ignore writes.

Registers
---------

All registers are reset to the values below by the hart reset.

==============================  ==============  ===================================================  =====
CSR                             number          fields                                               reset
==============================  ==============  ===================================================  =====
``mirqen0``                     0xBC0           bit i enables source i (sources 31 to 0)             0
``mirqen1``                     0xBC1           bit i enables source 32 + i                          0
``mirqpend0``                   0xBC2           bit i is the pending bit of source i, see below      0
``mirqpend1``                   0xBC3           pending bits of sources 63 to 32                     0
``mirqtrig0``                   0xBC4           bit i: 0 level, 1 rising edge (sources 31 to 0)      0
``mirqtrig1``                   0xBC5           trigger of sources 63 to 32                          0
``mirqthresh``                  0xBC6           bits 3:0 threshold, other bits read 0                0
``mirqlevel``                   0xBC7           bits 3:0 current level, bits 7:4 saved level         0
``mirqvec``                     0xBC8           bits 31:2 vector table base, bits 1:0 read 0         0
``mirqid``                      0xBC9           bits 5:0 source of the last entry, writes ignored    0
``mirqprio0`` to ``mirqprio7``  0xBD0 to 0xBD7  ``mirqprioK`` bits 4j+3:4j: priority of source 8K+j  0
==============================  ==============  ===================================================  =====

The other numbers from 0xBC0 to 0xBDF do not belong to the controller, so an
access to them is an illegal instruction. ``mirqid`` sits in the read/write
part of the CSR space, so writing it is legal. The write leaves the value
alone but is still a controller write, which refetches and empties the tree
(see *Events that change what requests*).

``mirqpend`` reads the pending bits as the request logic sees them in the same
cycle. For a level source that is the synchronized line, and writes do not
change it. For an edge source a write clears the bits that are 1 in the
written value (write 1 to clear). The controller receives the whole new value
from the CSR file, so ``csrw`` with a mask of the bits to clear is the form to
use. A ``csrrs`` would write back every bit that is already set and clear all
of them.

A write to ``mirqtrig`` changes the mode from the next cycle on. The edge
pending bit of a source is held at 0 while the source is level-triggered, so a
source switched to edge mode starts with nothing pending and waits for its next
rising edge.

Sources and pending
-------------------

Every line passes the synchronizer wrapper ``ams_sync`` (two flops) before it
reaches ``ams_irq``. The synchronizers sit in ``ams_top`` (``u_irq_sync``),
outside the hart, so that with the delayed lockstep both harts see the same
synchronized lines and a line that changes near a clock edge cannot resolve in
different cycles for each of them. ``ams_irq`` and ``ams_core`` take the
synchronized lines on ``irq_i``. We call *cycle 0* of a request the first
cycle in which the synchronizer's output flop (the second flop,
``u_irq_sync.sync_q``) holds the new value. The pending logic reads that flop
directly, so cycle 0 is also the first cycle in which the request is pending.

The synchronizers run on the hart reset, like ``ams_irq`` itself, so a
line that is already high when the hart leaves reset is seen as if it rose
at that moment. Its cycle 0 comes two edges after the release of the hart's
own reset, which is cycle 1 of the hart when the initializer has finished.
Every source is level-triggered and disabled after the reset, so the line is
pending from then on but requests nothing. The edge detector follows the
line from the same cycle, so a source that software later switches to edge
mode waits for the line to fall and rise again.

A level source is pending while its synchronized line is high. An edge source
becomes pending in the cycle its synchronized line goes from 0 to 1, and stays
pending until its entry is taken or software clears it. An edge that arrives in
the cycle the bit is being cleared, by a write or by the source's entry, is a
new event and leaves the bit set. Pulses shorter than a clock cycle may be
missed, and a level source that drops within two cycles of cycle 0 may still
be taken once.

Requests, priority and ties
---------------------------

A source requests when it is enabled, pending, and its priority is above both
the threshold and the current level. Priority 0 therefore never requests, and
a threshold of 15 blocks everything. Among the requesting sources the highest
priority wins, and equal priorities go to the lowest source number.

For example, with threshold 2 and current level 4, sources 3 and 9 at priority
6 and source 1 at priority 5 all pending, the controller offers source 3. A
source at priority 4 would not request at all, because it is not above the
level.

The winner is chosen by a two-stage priority tree. In cycle 0 each group of
eight sources picks its own winner, in cycle 1 the group winners are compared
and the result is checked against the current level (for ``req_o``) and the
saved level (for ``chain_o``), and the outputs come from flops in cycle 2.

Latency from the pin
--------------------

The latency is the same for every source and every mix of other requests.

=============  ============================================================
cycle          what happens
=============  ============================================================
before         the line changes somewhere inside a clock cycle
edge 1         the first synchronizer flop in ``ams_top`` samples it
cycle 0        the output flop holds it, the source is pending and can be
               read in ``mirqpend``
cycle 1        the group winners are compared
cycle 2        ``req_o``, ``req_id_o``, ``req_prio_o`` and ``req_vector_o``
               show the source, ``wake_o`` is high, and the back end may
               take it at WB
=============  ============================================================

So a line that rises 3 ns after clock edge 10 is sampled at edge 11, cycle 0
starts at edge 12, and ``req_o`` is high from edge 14 on. The architecture's
10-cycle entry counts from cycle 0.

Events that change what requests
--------------------------------

An entry, an mret, an exception entry and any write to a controller CSR
change the level or the programming that the request in flight was computed
from. Each of them empties the tree. ``req_o`` and ``chain_o`` are then low in the two cycles after the
event, and in the third cycle they show the answer computed from the new state.
This way the controller never offers a source that the level, the threshold or
an enable already excludes, and an interrupt that is just being taken is never
offered twice.

In cycle terms, ``req_o`` in cycle ``n`` is the request rule applied to the
state of cycle ``n-2``, provided that none of these events happened in cycle
``n-2`` or ``n-1``.

Entry and the current level
---------------------------

The back end takes the request shown on ``req_o`` by raising ``take_i`` in the
same cycle. At the end of that cycle the current level moves to the saved
field, the current level becomes the source's priority, ``mirqid`` records the
source, and an edge source's pending bit clears. A level source stays pending
until its device drops the line, which the handler must arrange before its
mret.

``mret_i`` copies the saved level back into the current level and leaves the
saved field as it is. An ``mret`` that unstacks a frame raises
``restore_i`` instead of ``mret_i`` at its commit, and the controller then
loads the current level from the frame's LEVEL field and the saved level
from its SAVED field (see *Register stacking*). ``level_o`` shows the current
level and ``saved_o`` the saved one, which a stacked entry writes into its
frame.

Exceptions save the level too. ``exception_i`` is raised in the cycle an
exception is taken at WB, and it copies the current level into the saved
field, much as the trap copies ``mstatus.MIE`` into MPIE. The current level
stays, and the exception handler's mret restores it.

Nesting
-------

There is one saved level, just as there is one ``mepc``. A nested entry
overwrites it, so a handler that sets MIE again, and so lets a higher
priority preempt it, saves ``mirqlevel`` on its stack together with
``mepc`` and ``mstatus`` and writes it back before its mret.

In this example the thread runs at level 0, source A has priority 5 and
source B has priority 9:

.. code-block:: asm

   handler_a:                      # level 5, saved level 0
       addi  sp, sp, -16
       sw    t0, 0(sp)
       csrr  t0, mepc
       sw    t0, 4(sp)
       csrr  t0, mstatus
       sw    t0, 8(sp)
       csrr  t0, 0xBC7             # mirqlevel = 0x05
       sw    t0, 12(sp)
       csrsi mstatus, 8            # priorities 6 to 15 may preempt from here
       ...                         # B enters: level 9, saved 5
                                   # B returns: level 5, saved 5
       csrci mstatus, 8
       lw    t0, 12(sp)
       csrw  0xBC7, t0             # level 5, saved 0 again
       lw    t0, 8(sp)
       csrw  mstatus, t0
       lw    t0, 4(sp)
       csrw  mepc, t0
       lw    t0, 0(sp)
       addi  sp, sp, 16
       mret                        # level 0

Without the restore, A's mret would leave the level at 5 and the thread would
block every source up to priority 5.

With register stacking enabled (``mstack.EN``) the hardware does this save.
The frame of each entry holds ``mepc``, the ``mstatus`` bits and both
levels as the entry found them, and each handler's ``mret`` puts them back,
so A needs only to set MIE. The same holds for an exception inside a
stacked handler, whose plain ``mret`` returns to the handler with its frame
still to be popped.

An exception inside an interrupt handler (an ``ecall`` there, say) is
handled the same way. Its entry saves the handler's level, so the exception
handler's mret returns to the handler at the handler's level. The saved field
then no longer holds the level the handler interrupted, just as ``mepc`` and
MPIE no longer hold the handler's own values, so a handler that raises
exceptions keeps ``mirqlevel`` on its stack together with ``mepc`` and
``mstatus`` and writes it back before its mret, as in the example above.

Tail chaining
-------------

When a handler returns while another source waits, the pipeline can go
straight to the waiting source's handler without returning first. In every
cycle ``chain_o`` says whether a source requests against the saved level
instead of the current one, that is, whether it is above both the saved level
(the level the mret would return to) and the threshold. ``chain_id_o`` is that
source and ``chain_vector_o`` its vector. The pipeline looks at them in the
cycle its mret commits, checks MPIE and MPP, and either chains or returns.

To chain, the pipeline raises ``chain_take_i`` together with ``mret_i``. The
saved level stays, the current level becomes the new source's priority,
``mirqid`` records it and an edge source's pending bit clears, exactly as for
an entry. Without ``chain_take_i`` the mret returns normally.

For example, A (priority 3) runs with saved level 1 while B (priority 2) waits.
B is below the current level, so ``req_o`` stays low, but it is above the saved
level, so ``chain_o`` is high. A's mret with a chain gives level 2 and saved
level 1, and B's own mret then returns to level 1.

Vectoring
---------

The vector table is an array of 32-bit handler addresses at the ``mirqvec``
base, one word per source, and it must lie in ITCM. The controller gives the
address of the table entry, ``base + 4 * id``, for the source on ``req_id_o``
(``req_vector_o``) and on ``chain_id_o`` (``chain_vector_o``). The two outputs
always carry the same source, because the request and the chain candidate come
from the same tree, and only ``req_o`` and ``chain_o`` differ. With ``mirqvec``
= 0x8000_0400, source 13's entry sits at 0x8000_0434.

Entry in the pipeline
---------------------

The hart takes the request at WB in the cycle ``req_o`` shows it, cycle 2 of
the entry, when ``mie.MEIE`` is set and either ``mstatus.MIE`` is set or the
hart runs in U-mode, unless an mret or a write to a controller CSR commits in
that cycle. The instructions in WB commit, except one that carries an
exception, which loses to the interrupt and does not commit. Everything
younger is flushed, a store in MEM does not write, and a running divide is
abandoned and runs again after the mret. ``mepc`` gets the pc of the next
instruction in program order that did not commit, ``mcause`` 0x8000_000B and
``mtval`` 0, and ``mstatus`` changes as for a trap. A CSR write that commits in
the take cycle (to ``mstatus``, say) is applied first.

Counted from the take cycle ``w``:

========  ==================================================================
cycle     what happens
========  ==================================================================
w         take at WB, the redirect to the vector table entry is registered
w+1       IF1 reads the packet that holds the entry (one bank)
w+2       IF2
w+3       IF3 corrects the word, picks the handler address (bit 0 cleared)
          and registers it for IF1
w+4       IF1 reads the handler's packet and the next one, as for any
          redirect, so the handler may start at any halfword
w+5, w+6  IF2 and IF3
w+7       the handler's first instruction issues (cycle 9 of the entry)
w+8       it is in EX (cycle 10)
========  ==================================================================

The release rule sees the entry as a stream start anchored at ``w`` that
waits for six unfrozen cycles.

An uncorrectable error in the entry's word, or an entry outside ITCM, turns
the entry into an instruction access fault. IF3 then sends IF1 to ``mtvec``,
and in ``w+3`` ``mcause`` becomes 1 and ``mtval`` the entry's address, while
``mepc`` keeps the interrupted pc. An uncorrectable error also raises the
back end's ``ecc_uncorrectable_o`` in ``w+3``, and the top-level port pulses
in ``w+4``. The exception handler issues in ``w+7`` all
the same. The level, ``mirqid`` and the edge pending bit change as for a good
entry.

An mret that commits in WB cycle ``w`` chains when it would return with
interrupts enabled (MPIE set, or MPP is U), ``chain_o`` is high and
``mie.MEIE`` is set. ``mepc`` and the saved level stay. ``mstatus`` ends as an
mret followed by an entry leaves it: MIE clear, MPIE and MPP as they were in
the handler, and MPRV cleared when MPP is U. ``mcause`` is 0x8000_000B,
``mtval`` 0, and the vector read follows as for an entry, so the new handler
issues in ``w+7``. With ``mstack.EN`` set, an ``mret`` with ``mstack.FRAME``
clear never chains, and an ``mret`` that unstacks a frame can chain in any
cycle of its reads (*Timing*, section *Chains with a frame*).

``wfi`` issues alone, and nothing younger issues while it is in EX, MEM or WB.
It waits in WB while ``wake_o`` is low, with ``sleep_o`` high, and commits in
the first cycle in which ``wake_o`` is high. If the interrupt can be taken, it
is taken in that cycle. Otherwise ``wfi`` redirects to the next instruction
like a refetching CSR write. A line whose cycle 0 is ``c`` therefore ends a
waiting ``wfi`` in ``c+2``. In U-mode ``wfi`` is an illegal instruction.

Slot cycles
~~~~~~~~~~~

The slot counter's count 15 freezes the hart in slot mode, and in strict mode
while the slave port holds an ITCM write. A slot that falls in the take cycle
``w`` or in any of ``w+1`` to ``w+7`` is held off: the count runs on,
``mslotcnt`` reads it unchanged, and the slot happens in ``w+8``, the first
cycle after the handler's issue. The same holds for a chain, counted from the
mret's WB cycle. Eight cycles hold at most one slot. Register stacking
holds slots over longer windows and can owe two of them, which are then
taken in consecutive cycles (*Timing*, section *Owed slots*). A slot in cycle 0 or 1 of
the entry is not held. It freezes the pipeline, but the controller runs on and
the take still comes in cycle 2.

To hold off a slot in the take cycle itself, the back end decides the take
from flops only (the request, the enables, the WB stage registers and the
controller's decode of the CSR address in WB) and passes it to the slot
counter in the same cycle.

Rules for the back end
----------------------

* ``take_i`` is raised only in a cycle in which ``req_o`` is high, and takes
  the source on ``req_id_o``.
* ``chain_take_i`` is raised only together with ``mret_i`` and in a cycle in
  which ``chain_o`` is high.
* ``take_i`` and ``mret_i`` are never high in the same cycle.
* Neither is raised in a cycle in which a write to a controller CSR commits.
  Such a write redirects from WB anyway, and taking a request in the same cycle
  could enter a source that the write has just disabled or masked.
* ``exception_i`` is never high together with ``take_i`` or ``mret_i``. A
  bad vector table entry and a failed frame are not reported on it, because
  their entry has already saved the level.
* ``restore_i`` is raised only for the commit of an ``mret`` that unstacks
  a frame, and alone. A chain of such an ``mret`` raises ``mret_i`` and
  ``chain_take_i`` as any chain does.
* ``wake_o`` is high when any enabled source is pending, whatever its priority,
  the threshold and the levels, two cycles after the pending bit shows, which
  is the latency of ``req_o``. A ``wfi`` leaves on it, and the entry then
  follows the ordinary request rule.

The bound checker ``ams_irq_checker`` asserts these rules, and also that every
request shown agrees with the current level, threshold and enables, that both
vectors are ``base + 4 * id`` and that an emptied tree shows nothing for two
cycles.

Ports
-----

=====================  ======  =====  ===============================================
port                   dir     width  meaning
=====================  ======  =====  ===============================================
``irq_i``              in      N      interrupt lines, synchronized in ``ams_top``
``csr_valid_i``        in      1      a CSR instruction in WB accesses 0xBC0 to 0xBDF
``csr_addr_i``         in      12     its CSR number
``csr_write_i``        in      1      it writes
``csr_wdata_i``        in      32     the whole new value
``csr_rdata_o``        out     32     read data for ``csr_addr_i``, combinational
``csr_hit_o``          out     1      ``csr_addr_i`` is a controller CSR
``req_o``              out     1      a request is offered
``req_id_o``           out     6      its source
``req_prio_o``         out     4      its priority
``req_vector_o``       out     32     address of its vector table entry
``take_i``             in      1      the back end takes the request at WB
``mret_i``             in      1      an mret commits without a frame, or chains
``exception_i``        in      1      an exception is taken at WB
``chain_o``            out     1      a tail chain is possible
``chain_id_o``         out     6      its source
``chain_vector_o``     out     32     address of its vector table entry
``chain_take_i``       in      1      the mret chains into ``chain_id_o``
``level_o``            out     4      current level
``saved_o``            out     4      saved level
``restore_i``          in      1      a stacked ``mret`` commits, load both levels
``restore_level_i``    in      4      the current level to load
``restore_saved_i``    in      4      the saved level to load
``wake_o``             out     1      an enabled source is pending
=====================  ======  =====  ===============================================

Verification
------------

The unit test (``make test-irq``) runs the controller at 64 and at 8 sources
against a cycle model in the testbench that follows the rules on this page,
with an ``ams_sync`` on the hart reset in front of it as in ``ams_top``, and
compares every output and the CSR read data in every cycle. Directed parts
measure the latency from the pin in cycles 0, 1 and 2 at several arrival times
within the cycle, order ties, and step the threshold, the level and the saved
level around a source's priority. The random part toggles the lines (pulses
shorter than a cycle included), programs the CSRs, and drives a small pipeline
stand-in with takes, nested handlers that save and restore ``mirqlevel``,
exceptions in thread code (inside critical sections too) and inside handlers,
mrets and chains, with hart resets in mid-traffic. A run fails when it did not
reach a minimum number of takes, chains, nested entries, ties and exceptions
in both places.

In the hart, ``ams_irq_entry_checker`` (bound into ``ams_core`` for
simulation) asserts that the handler issues exactly seven cycles after every
take and chain, unless its first instruction is a load or store that waits
for a stacked take's frame, that none of these cycles is frozen, and that the
vector read ends in the third cycle. The interrupt programs in
``dv/tests/cases/irq`` run on the top-level testbench against the reference
model, and so do the stacking programs in ``dv/tests/cases/stack``, which
also check the levels that each stacked ``mret`` restores.
