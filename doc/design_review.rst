Design review
=============

The plan of Amidships-MCU was reviewed before design work started, and again
once the first units were under way. The reviewers worked concrete cases
through the plan (requests meeting on one state, full queues, errors and
resets in mid-operation) and recomputed its budgets. Every fault they could
show is listed below with the failing case, its severity, the fix now in the
design, and the test or run that covers it. A covering entry names only tests
and runs that exist in the repository, and it says which part of the case no
test reaches yet. Whether a named test passes is reported by ``make test``
and, for the proofs, by ``make formal``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A two-packet loop held in a locked BTIC entry ends in a taken branch
       (``addi; addi`` then ``addi; bnez``), or a ``jal`` sits at a branch
       target. Only IF3 ran the lookahead decoder, so a branch supplied by the
       BTIC was predicted a cycle late or never. Every iteration lost a cycle,
       or instructions were lost.
     - high
     - A BTIC entry also holds the first predicted-taken transfer among its
       bytes, with its target computed. A hit registers that redirect for IF1
       in the next cycle.
     - ``dv/unit/fetch/tb_fetch.sv`` (hits whose bytes hold a transfer) and
       ``dv/tests/cases/btic/btic_loops.S``
   * - DR-2
     - The release schedule counted fetched packets on through an 18-cycle
       divide and released about 20 packets while the hardware holds 7. ITCM
       table loads after the divide then took every ITCM cycle from fetch, and
       the aligner waited for packets that counted as released, so
       ``mcycle`` ran above the model.
     - high
     - The release rule now only holds the first issue of a stream until its
       release cycle. Every event that takes an ITCM cycle from fetch also
       stops issue for that cycle and stops the release clock.
     - the assertion that a released stream always has an instruction in
       slot 0 (``ams_backend_checker``, in every simulation at the default
       queue depth), and ``dv/tests/cases/timing/divide_then_itcm_loads.S``
   * - DR-3
     - A branch target, return address, loop head or handler whose first
       32-bit instruction starts at byte 6 of a packet spans two packets. With
       one packet a cycle it cost one more cycle on a hit, a miss, a
       mispredict and a ``jalr``, and made interrupt entry 11 cycles.
     - high
     - ITCM is split into an even and an odd packet bank, and the first read
       of a stream takes two packets. A BTIC entry holds the 16 bytes from the
       target.
     - ``dv/unit/fetch/tb_fetch.sv`` (target offered in time at every
       offset), ``dv/tests/cases/timing/target_offsets.S`` (miss,
       mispredict and ``jalr``) and ``dv/tests/cases/btic/btic_offsets.S``
       (hits), ``dv/tests/cases/irq/irq_latency.S`` (interrupt entry with
       the handler at every offset)
   * - DR-4
     - A backward branch predicted taken resolves not taken. Its pending fill
       was not younger than the flush point, so it survived and later wrote
       an entry without data. The outcome was wrong instructions or a miss,
       depending on how far fetch had run ahead.
     - high
     - A pending fill belongs to its branch. It is discarded, with its victim
       and the round-robin pointer restored, when the branch is flushed or
       resolves not taken.
     - ``dv/unit/fetch/tb_fetch.sv`` (fills discarded on flushes and
       not-taken branches, against its own program-order table),
       ``ams_btic_checker`` (fills commit in order) and
       ``dv/tests/cases/btic/btic_flush.S`` (a later taken branch to the
       target still misses)
   * - DR-5
     - A core store into ITCM or a slave write lands between the two halves of
       a BTIC supply, or after a younger branch has already looked up the
       BTIC. The result is a stale packet, and hit and miss counts that differ
       from a program-order model.
     - medium
     - A hit supplies all 16 bytes in one cycle. ``fence.i`` and a core store
       into ITCM flush at commit and refetch. A slave write flushes in its
       grant cycle and the hart refetches from its next commit point (see
       DR-17 for the grant cycle).
     - ``dv/tests/cases/btic/btic_flush.S`` (``fence.i`` and core stores),
       ``dv/unit/fetch/tb_fetch.sv`` (slave writes in slot cycles, with the
       code changed at every flush), the ``prove`` task of
       ``formal/btic/btic.sby`` (no hit older than the last flush, slave
       flushes included) and the ``btic_bmc`` and ``calm_btic_bmc`` tasks of
       ``formal/fetch/fetch_order.sby``. At the top level
       ``dv/tests/cases/dma/dma_itcm_btic_lock.S`` rewrites the target of a
       locked entry while the hart loops on it, and ``dma_itcm_patch.S``
       rewrites code the hart is about to run.
   * - DR-6
     - After power-up a core store, which is always a read-modify-write, reads
       a never-written word with a random syndrome. Most such syndromes are
       uncorrectable, so the store traps, and software cannot clear DTCM with
       32-bit stores.
     - high
     - An initializer writes zero with valid check bits into every word after
       ``rst_ni``. The hart and the slave port wait for it.
     - ``dv/unit/tcm/tb_tcm.sv`` (requests in the first cycle after the
       initializer), ``dv/tests/cases/timing/dtcm_first_store.S`` (first
       stores all over DTCM from a random start state) and
       ``dv/tests/cases/reset/system_reset_mid_program.S``, and
       ``dv/tests/cases/dma/dma_system_reset.S`` (slave bursts wait for the
       initializer)
   * - DR-7
     - A TCM store writes at the end of MEM. An interrupt taken while it sat
       in WB replayed it, rewriting a command word after the handler had
       changed it. Separately, a younger DTCM store wrote before an older
       peripheral load returned its bus error.
     - high
     - The instruction in WB always completes unless it carries the exception
       being taken, and a store in MEM does not write in a take cycle. For
       the peripheral case the review asked that a TCM memory op wait in ID
       behind an older peripheral access. The design instead freezes the
       whole hart from the access's WB cycle to its response, so a store
       behind it writes only after the access has succeeded and is flushed
       when it fails.
     - ``dv/tests/cases/timing/store_next_to_trap.S`` (a store in MEM
       beside a trap), ``dv/tests/cases/irq/irq_exception.S``, and for the
       peripheral case ``dv/tests/cases/periph/periph_errors.S`` (nothing
       younger done after a bus error) and ``periph_irq_error.S`` in the same
       folder
   * - DR-8
     - In slot mode a core loop stores to one DTCM word every cycle, and a
       slave partial write to that word re-reads it in every slot because the
       word changed in between. The write burst never completes.
     - high
     - A requester holding a word for a read-modify-write updates its copy
       with every other write to that word and never reads it again. A slave
       partial beat therefore needs at most two slots.
     - ``dv/unit/slave/tb_axi_slave.sv`` (runs in which the hart writes the
       held word in every cycle it owns, and every partial beat must write
       within two slot periods) and ``dv/tests/cases/dma/dma_slot_mode.S``
   * - DR-9
     - An exception is taken inside an M-mode critical section (MIE clear),
       and its ``mret`` tail-chained into a pending interrupt because the
       chaining ignored MPIE.
     - high
     - An ``mret`` tail-chains only when it would return with interrupts
       enabled (MPIE set, or MPP is U) and the winner is above both the
       return level and the threshold.
     - ``dv/unit/irq/tb_irq.sv`` (the controller's chain candidate) and
       ``dv/tests/cases/irq/irq_exception.S`` (no chain from an ``mret`` that
       returns with interrupts disabled)
   * - DR-10
     - A double-bit error in a vector table entry sent the hart to a corrupted
       handler address, with no fault and no capture.
     - high
     - A vector read with an uncorrectable error raises an instruction access
       fault through the exception vector (``mtval`` the entry address,
       ``mepc`` the interrupted pc) and the uncorrectable-ECC event, at a
       fixed cost.
     - ``dv/tests/cases/irq/irq_vector_double.S``
   * - DR-11
     - An ITCM data access in the first fetch cycle of a redirect delayed the
       target, so a following branch or a paired ``jalr`` cost 3 or 5 cycles
       instead of 2 or 4.
     - medium
     - An ITCM data access stops issue for the cycles it takes from fetch (one
       for a load, two for a store), so it has its own fixed cost and branch
       costs do not change.
     - ``dv/tests/cases/timing/itcm_access_then_transfer.S`` and
       ``dv/tests/cases/timing/itcm_freeze.S``
   * - DR-12
     - A slave slot inside an interrupt entry made the entry 11 cycles on some
       runs.
     - medium
     - The hart freezes for each slot cycle, but a slot that falls inside an
       interrupt entry or a tail chain is taken in the first cycle after it.
     - ``dv/tests/cases/irq/irq_slot_hold.S`` (16 entries and 16 chains that
       put the take and the ``mret`` at every phase of the slot counter, with
       DMA traffic in the slots), ``dv/tests/cases/irq/irq_wfi_slot.S`` (a
       take from a waiting ``wfi`` at every phase) and
       ``ams_irq_entry_checker``, bound into ``ams_core`` in every
       simulation, which asserts that no cycle from the take to the
       handler's issue is frozen. The matching proof
       (``formal/irq/core.sby``) is written but not run.

The budget figures were recomputed and held: every stage fits 2.5 ns, with
IF1 the longest at about 2.0 ns because the ITCM grant waits for the EX
address add. Four read and two write register ports cover both pipes, the
divider and the write-back of AXI loads, four pending fills are enough, and
eight and four ``fakeram7_2048x39`` macros give 64 and 32 KiB. The
1.25 IPC target could not be checked without the FOC code at the time.

Both figures are measured now. ``make ipc`` gives 1.305 on the FOC step, and
``make synth`` meets 2.5 ns at the slow corner before layout with a worst
slack of +37 ps. The margin was lost for a while when debug and the master
port were merged (down to -639 ps inside the hart), and came back once the
master port registered its response, which costs a peripheral access one more
cycle. Later changes moved the whole-chip figure between -112 ps and +44 ps.
A path from the BTIC's fill ring through the ITCM grant into the slave port's
held copy was cut by registering the snoop, and at the current RTL the worst
path, from the fetch queue's head pointer through issue back to the queue's
entries, misses by 29 ps. Every unit then met 2.5 ns after its own layout. The chip
is now laid out in one piece (*Layout*).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-13
     - A BTIC entry is filled while the hart runs in M-mode. Software then
       drops to U-mode, or narrows the execute permission of that region in
       the PMP. A later hit supplies the packets without the fetch PMP check,
       which only IF2 performs, so U-mode executes code it may not run.
     - high
     - A hit is checked against the current PMP settings and privilege in the
       cycle after the lookup, and the fault flags travel with the supplied
       instructions.
     - ``dv/tests/cases/pmp/pmp_exec.S`` (U-mode execute refused on targets
       that M-mode cached in the BTIC, per word and on the upper half of a
       32-bit instruction), ``dv/tests/cases/pmp/pmp_lock.S`` (a routine
       locked after it was cached) and ``dv/unit/fetch/tb_fetch.sv`` (a phase
       in which every packet a hit supplies is refused)
   * - DR-14
     - ``core_rst_ni`` is asserted while a store's read-modify-write is
       between its read and its write, or in the cycle its write is granted.
       Resetting the hart at once would leave the word half merged or abandon
       a granted write.
     - high
     - The core reset is synchronized on both edges. Its assertion first
       blocks the hart's TCM and bus requests and asserts the hart's reset one
       cycle later.
     - ``dv/tests/cases/reset/core_reset_early.S``,
       ``core_reset_mid_program.S`` and ``core_reset_long.S`` in the same
       folder, and ``dv/tests/cases/dma/dma_core_reset.S``
   * - DR-15
     - A packet with a double-bit error is captured into a BTIC entry or a
       pending fill without its error flag. Every later hit supplies the
       corrupted instruction, and it executes without a fault.
     - high
     - BTIC entries and pending fills store the uncorrectable-error flag of
       every packet they hold and pass it on with every hit.
     - ``dv/unit/fetch/tb_fetch.sv`` (the fault flags of every offered
       instruction, BTIC hits included, against the memory image)
   * - DR-16
     - A divide issues together with a younger instruction. An interrupt
       abandons the divide and sets ``mepc`` to it, so the younger partner,
       already done, runs a second time after the return.
     - high
     - A divide ends its issue group.
     - ``dv/unit/issue/tb_issue.sv`` (its pairing model ends a group at a
       divide) and ``dv/tests/cases/irq/irq_divide.S``
   * - DR-17
     - In strict mode a slave write into ITCM is granted in whatever cycle the
       hart leaves ITCM free, which depends on fetch run-ahead. The BTIC flush
       and refetch that follow then fall at a cycle that the timing model
       cannot predict, and an instruction already fetched from that word can
       still execute with its old contents.
     - medium
     - Slave writes into ITCM are performed only in slot cycles, in both
       arbiter modes. In strict mode a slot is opened only for a pending ITCM
       write. A slot that writes ITCM flushes the BTIC and makes the hart
       refetch from its next commit point as a WB redirect anchored at that
       slot cycle, so the timing model can count the cost from the slot
       counter.
     - ``dv/unit/slave/tb_axi_slave.sv`` (ITCM writes only in slot cycles,
       with slots opened for pending writes as in strict mode),
       ``dv/unit/tcm/tb_tcm.sv`` (the slot counter opens a slot for a pending
       ITCM write), ``dv/tests/cases/dma/dma_hart_in_reset.S`` (ITCM writes in
       strict mode while the hart is in reset), the fetch unit test for the
       flush, and the programs ``dma_itcm_*.S`` in ``dv/tests/cases/dma``,
       which write ITCM while the hart runs in both arbiter modes, with the
       slot and the refetch checked against the reference model.

Later findings
--------------

The first row was found by the fetch unit testbench. DR-19 to DR-25 come from
a third review, of the rules for BTIC short fills and for slave writes into
ITCM while the hart runs, made from the requirements, the plan and the
specification pages alone. DR-26 to DR-31 come from a review of the
interface page made from the documents alone, and from random programs with
traffic run over several hundred seeds. DR-32 to DR-35 come from reading
release 1.3's RTL, constraints and make flow against the specification, and
DR-36 from the synthesis estimate of release 1.4.

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-18
     - A transfer misses the BTIC after older ITCM data accesses took fetch
       cycles, and an interrupt is taken in the transfer's WB cycle. The fill
       is closed before it holds 16 bytes and still writes its entry, so a
       later hit offers its target up to two cycles after the model says.
     - medium
     - A miss counts only once the first instruction at the target has
       issued. A fill writes its entry only after that, when it always holds
       16 bytes or its own transfer. A redirect or flush before it undoes the
       miss, and the table is left as it was.
     - ``dv/unit/fetch/tb_fetch.sv`` (late hits fail, undone misses in its
       table), ``ams_btic_checker``, ``make formal-btic-prove``, and
       ``btic_short_fill.S``, ``btic_short_fill_flush.S`` and
       ``btic_short_fill_irq.S`` in ``dv/tests/cases/btic``
   * - DR-19
     - A slave write into ITCM takes the slot in cycle 1 of an interrupt
       entry, so its refetch cycle is the take cycle. One rule dropped WB
       there and the other committed it, so ``mepc`` and a waiting ``wfi``
       differed between the two.
     - high
     - The take wins. WB commits as at any take, a waiting ``wfi`` included,
       EX and MEM are dropped and ``mepc`` is the pc after the commits.
     - ``dv/tests/cases/dma/dma_itcm_irq.S`` and ``dma_itcm_irq_slot.S`` (writes
       beside entries and tail chains at random slot phases, four seeds)
   * - DR-20
     - A partial-strobe slave write into ITCM read its word in a cycle that
       fetch left free, so the slot of its write, and the hart's refetch,
       moved by a slot period with fetch run-ahead.
     - high
     - The read of a partial ITCM beat also takes a slot, opened for it in
       strict mode, and its write takes the next one. The read slot freezes
       the hart and flushes nothing.
     - ``dv/unit/slave/tb_axi_slave.sv`` (no such read outside a slot) and
       ``dv/tests/cases/dma/dma_itcm_partial.S``
   * - DR-21
     - An ITCM data access whose freeze falls on a slot cycle, with a missed
       transfer's first read lost to the access. Counting the freeze in wall
       cycles absorbs it in the slot and makes the target late.
     - medium
     - Stage offsets count only cycles in which the hart moves, so a freeze
       due on a slot falls on the next such cycle. The hardware already did
       this and the timing page now says so.
     - ``dv/tests/cases/timing/itcm_freeze_slot.S`` (ITCM loads, stores and
       jumps at all 16 slot phases) and the back end's assertion that the
       aligner never waits after a stream's release
   * - DR-22
     - The cycle after a slave write's slot, where an ITCM access in EX or a
       store write in MEM could take ITCM from the refetch or write for an
       instruction that is dropped.
     - medium
     - Both are killed there as at any WB redirect, and freezes due after the
       slot are cancelled. The hardware already did this, and the timing page
       now says so.
     - the random programs with traffic and the ``dma_itcm_*.S`` programs.
       No program is aimed at this cycle alone.
   * - DR-23
     - The target's first instruction issues, and a discard or flush comes in
       the next cycle, when the BTIC learns of the issue. The rule did not say
       whether the fill is released by then.
     - high
     - The fill counts as released in that cycle, frozen slot cycles
       included. The hardware already did this, and the fetch page now says
       so.
     - ``dv/unit/fetch/tb_fetch.sv`` and the BTIC short-fill programs. No
       program is aimed at this cycle alone.
   * - DR-24
     - A slave write meets a peripheral access that is still waiting, or
       whose response is waiting in the port, or that faults. The pages named
       the wrong pc for the refetch (the pc after the access rather than after
       its pair) and left the response cycle and the error case open.
     - high
     - The access is kept from its first WB cycle until it commits. The
       refetch goes to the pc after the last commit of that cycle, and a
       trap, a take or a debug halt there replaces it.
     - ``dv/tests/cases/dma/dma_itcm_periph.S`` and
       ``dv/tests/cases/periph/periph_slot_mode.S``
   * - DR-25
     - Wording: the back end's BTIC notice table still described the fill
       rule before the short-fill change, and the halt cycle beside a slave
       write's refetch could be read two ways.
     - low
     - Both pages were corrected.
     - none needed
   * - DR-26
     - An ``mret`` or a write to a controller CSR sits in WB in the first
       unfrozen cycle after a slave write's slot, while an interrupt
       qualifies. The pages did not say whether the refetch drops it, whether
       it chains and whether it still keeps a take out of that cycle.
     - medium
     - Both are dropped by the refetch, the ``mret`` does not chain there,
       and both keep the take out of that cycle, as the hardware did. The
       model took the interrupt there and was corrected.
     - ``dma_itcm_mret_chain*.S``, ``dma_itcm_irqcsr*.S``
   * - DR-27
     - A debug resume is requested in the slot of a slave write into ITCM
       while the hart is halted. The hart refetches in the next cycle, and
       the pages said only that a resume is taken in the next unfrozen cycle.
     - medium
     - The refetch cycle holds the resume back as it holds a halt, and the
       debug module keeps its request until ``dbg_running_o``. The model was
       corrected to the hardware's rule.
     - ``debug_resume_itcm.S``, ``random_traffic_125``, ``_185``, ``_325``,
       ``_327``, ``mixed_traffic_14``, ``_26``, ``_29``
   * - DR-28
     - A take ends a waiting ``wfi`` in the cycle that a waiting slave write
       into ITCM would use as its slot. The pages did not say which comes
       first.
     - medium
     - The take holds the slot, the ``wfi`` commits in the take cycle and
       the write lands in ``w+8``, where it drops the handler's first
       instruction. The model took the interrupt a cycle late and was
       corrected.
     - ``dma_itcm_wfi.S``, ``mixed_traffic_66``
   * - DR-29
     - A transfer that missed the BTIC is paired behind a peripheral access
       whose wait a slave write into ITCM interrupts. Its fill is flushed by
       the write, yet it commits after the response. The BTIC checker
       expected the fill at the commit and the model kept the entry.
     - medium
     - The fill stays dropped, the table and the round-robin pointer stay as
       they were, and the checker skips the commit notice of that cycle. A
       transfer in the same place that hit the BTIC at its lookup counts as a
       miss in ``mhpmcounter3`` and leaves the table as it was too.
     - ``dma_itcm_periph_btic.S``, ``dma_itcm_periph_hit.S``,
       ``mixed_traffic_32``
   * - DR-30
     - A WRAP burst of a length other than 2, 4, 8 or 16 beats reaches the
       slave port. It walked a broken address mask.
     - medium
     - Such a burst runs as INCR, and every beat is answered.
     - ``dv/unit/slave`` (illegal lengths and unaligned starts)
   * - DR-31
     - The pages disagreed on the cycle of ``ecc_uncorrectable_o`` (the
       trap cycle or one later, and ``w+3`` or ``w+4`` for a bad vector
       entry), and left open what a core reset does to a held debug request,
       a register access and an interrupt line held high.
     - low
     - The pulse comes one cycle after the back end's trap cycle (``w+1``,
       ``w+4`` for a vector entry). A held halt request halts the hart in
       cycle 0 with ``dpc`` at the boot address, a caught register access
       gets no done, and the synchronizers of the interrupt lines reset with
       the hart.
     - ``dv/tb/ams_tb_error_port.sv`` in every program,
       ``debug_halt_from_reset.S``, ``debug_access_core_reset.S``,
       ``debug_access_dropped.S``, ``core_reset_irq_held.S``
   * - DR-32
     - ``boot_addr_i`` is odd (0x8000_0101). IF1 kept only bits 31 to 1 of
       the boot redirect, so the hart ran the code at 0x8000_0100 instead of
       taking an instruction access fault on the first instruction.
     - medium
     - IF1 keeps bit 0 of a redirect target and faults the whole stream
       without reading ITCM, and the first instruction carries bit 0 in its
       pc, so ``mtval`` is the boot address and ``mepc`` has bit 0 clear.
       The commit pc before the first instruction, and so ``dpc`` of a halt
       there, has bit 0 clear.
     - ``boot_addr_odd.S``, ``boot_addr_odd_outside.S``,
       ``boot_addr_odd_halt.S`` in ``dv/tests/cases/reset``, odd targets in
       ``dv/unit/fetch/tb_fetch.sv``, ``ams_fetch_checker``
   * - DR-33
     - At the proof sizes (a fetch queue of two packets) a stream of 32-bit
       instructions outruns the fetch room budget, so issue waits for bytes
       and the back end checker's no-starvation assertion stopped the
       simulation of a build that the documents list.
     - low
     - The timing rules are promised at the default sizes only, and the
       assertion is built only from the default queue depth up. Nothing is
       lost or reordered at depth two.
     - ``small_queue_straight.S``, ``small_queue_loop.S`` and
       ``small_queue_li.S`` at the proof sizes with commit values compared,
       with and without the checker hart, and at the default sizes with
       cycles compared
   * - DR-34
     - A core reset asserts while the hart holds a slot for an interrupt
       entry. The hart's flops cleared at the reset edge, and the change ran
       through clear arcs, which no timing check covers, into the slot
       counter, the ITCM arbiter and the macro pins within the same cycle.
       The same held for ``mtcmarb``'s mode, the ECC reports, the capture
       clears, the interrupt synchronizers, the debug and status outputs
       and the lockstep compare.
     - high
     - Every hart output into logic that keeps running through a core reset
       passes ``ams_hart_isolate``, which shows its reset value from the
       first blocked cycle, a cycle before the hart reset asserts. The
       checker hart's outputs pass a second one, two cycles later.
     - ``core_reset_block_slot_*.S`` and ``core_reset_block_ecc_*.S`` in
       ``dv/tests/cases/reset``, the port checks of
       ``dv/tb/ams_tb_core_reset.sv`` in every run with a core reset, and the
       bound checker of ``ams_hart_isolate``
   * - DR-35
     - ``make ipc`` printed a miss of the 1.25 IPC target and exited 0, and
       no CI part ran it. ``make synth`` passed any worst slack it could
       read.
     - medium
     - Both fail on a miss or an unreadable figure, and the IPC check runs
       in ``make test-top``.
     - ``make ipc`` with the target raised above the measured figure fails;
       ``foc_ipc`` in ``make test-top``; ``make synth``
   * - DR-36
     - The checker hart's block (DR-34) gated each compared output in front
       of the lockstep unit's checker-side compare register. Those gates lay
       at the end of the checker hart's longest output paths, from its WB
       register into that register, and the whole chip's synthesis estimate
       missed 2.5 ns at the slow corner.
     - medium
     - The checker hart's outputs enter the compare register unblocked. The
       checker hart's reset clears that register to the blocked values, and
       a flop of the block selects the blocked values for the compare, so
       the compare sees what it saw before in every cycle and the clear arc
       ends behind the block.
     - ``make synth``; ``lockstep_core_reset_block_*.S``, the core reset
       and lockstep programs; the unit test and proofs of the lockstep unit;
       ``ams_lockstep_checker`` in every run

Delayed lockstep
----------------

The checker hart was reviewed before its design started, from the
requirements and the plan alone, for faults of every kind across the
addition.

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LS-1
     - A single upset in the checker hart or the lockstep unit sets the
       error, which held until ``rst_ni``. A core reset brings the harts back
       in step, but the error stays set, so a later real fault shows nothing,
       and ``rst_ni`` would run the initializer again and wipe the firmware.
     - high
     - ``lockstep_clear_i`` clears the error and the groups, and a core reset
       brings the harts back in step.
     - ``lockstep_core_reset_clear.S`` (fault, core reset, clear, second fault
       detected at t + 4), ``lockstep_clear_meets.S``, and the
       ``clear`` properties of ``make formal-lockstep-detect``
   * - LS-2
     - Test compares did not set the error, so a stuck error flop or a stuck
       test mask passed the self-test. A stuck walker passed after one bit a
       group, and a block built without the checker passed with its output
       tied low.
     - high
     - Test compares set the groups and the error, and the test fails when
       the walk does not complete. With ``LOCKSTEP`` at 0,
       ``lockstep_test_fail_o`` follows ``lockstep_test_i``.
     - ``lockstep_self_test.S`` (every group, the error, no failure, then a
       clear), its run on the build without the checker hart
       (``make test-lockstep0``), ``lockstep_test_short.S``, and
       ``make formal-lockstep-selftest``
   * - LS-3
     - The synchronized interrupt lines and the corrected-ECC events went
       straight to the checker hart, which then took every interrupt two of
       its cycles early and counted ECC events early. Every program with an
       interrupt gave a false error.
     - medium
     - Every input of ``ams_core`` passes the delay line, built from one
       packed struct. The synchronizers sit in ``ams_top`` ahead of the
       split.
     - every top-level program with ``lockstep_error_o`` checked low in
       every cycle, the interrupt, tail-chain, ``wfi`` and ECC programs
       among them (``irq_chain.S``, ``irq_wfi.S``, ``ecc_data.S``),
       and ``lockstep_input_delay.S``
   * - LS-4
     - The commit trace group was a simulation model with no hardware, so
       fault runs measured a compare that silicon lacks.
     - medium
     - The trace is not compared. The two register-file write ports are
       brought out of ``ams_core`` and compared instead.
     - ``lockstep_regfile_overwritten.S`` (a flipped register that is later
       written, caught at the write port at t + 4), ``lockstep_regfile_main.S``
       and ``lockstep_regfile_checker.S``
   * - LS-5
     - Payloads without their valid (RAM outputs after a write, idle request
       fields) are undefined, and unknown in a run from X, so the sticky
       error turned unknown in the gate-level run.
     - medium
     - Valid and handshake bits are always compared, payloads only under the
       main hart's registered valid. No reset is added to the main hart's
       datapath.
     - the gate-level run of ``make pnr`` (``lockstep_error_o`` known and low
       from reset on), random initial state that differs between the harts in
       every top-level program, and the masked payloads of
       ``make formal-lockstep-detect``

Floating point on integer registers
-----------------------------------

The FPU was reviewed before its design started, from the requirements and
the plan alone, for faults of every kind across the addition.

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - FP-1
     - The plan's proof said a float op writes its result two cycles after it
       issues. An ``fadd.s`` issued in cycle 10 is in WB and writes ``a0`` in
       cycle 13, and a dependent issued in 13 takes it from the write-back
       register in 14, so the property failed on every op, and a design built
       to it would have moved the write into MEM. As worded it also failed
       for a slot cycle in the middle, which moves the write a cycle, and for
       an op flushed by an interrupt, which never writes.
     - medium
     - The write and the flag accrual happen in WB, the third cycle in which
       the hart moves after issue (the eighteenth for ``fdiv.s`` and
       ``fsqrt.s``), and a flushed op writes nothing. The proof counts only
       cycles in which the hart moves.
     - ``make formal-fpu_latency-prove`` (commit and flags in the third moving
       cycle, the eighteenth for ``fdiv.s`` and ``fsqrt.s``, nothing from a
       flushed op, by induction) with its planted faults in
       ``make formal-fpu-faults``, its simulator form in every top-level
       program, ``fpu_slot_mode.S`` and ``fpu_irq_pipeline.S``
   * - FP-2
     - ``fneg.s`` (``fsgnjn.s a0, a1, a1``) with ``a1`` = 0x7FC01234 must give
       0xFFC01234 with no flag, but the plan gave the canonical NaN on every
       NaN result, so the model and the RTL would have agreed and QEMU would
       have failed every NaN input to sign injection. ``fsgnj.s`` of a
       signaling NaN must leave NV clear.
     - low
     - The canonical NaN applies to arithmetic ops, conversions, ``fmin.s``
       and ``fmax.s``. The three sign-injection instructions copy the payload
       and raise no flag.
     - ``fpu_sign_injection.S`` on the hart and on QEMU (``make qemu-check``),
       the sign-injection cases of ``make test-softfloat`` and the FPU unit
       test (``make test-fpu``)

Hardware register stacking
--------------------------

Register stacking was reviewed before its design started, with only the
requirements and the plan to go on. The review looked for faults in
ordinary operation, at limits, in errors and mode changes, and against the
budgets.

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - HS-1
     - A stacked handler traps without stacking, by ``ecall``, ``ebreak``,
       a breakpoint or an access that software emulates, or an interrupt
       taken with the enable clear preempts it. The trap clears the frame
       bit and nothing remembers it, so after the trap handler returns, the
       stacked handler's ``mret`` is a plain one. It goes to whatever MPP
       holds (U-mode under an M-mode thread), never pops the frame, and
       leaves ``x2`` 80 bytes down.
     - high
     - A previous-frame bit, kept like MPIE. Every trap that does not stack
       moves the frame bit into it and clears the frame bit, and an
       ``mret`` without a frame moves it back. The frame's status word
       keeps both bits of the interrupted code.
     - ``dv/tests/cases/stack/stack_hs1_exceptions.S`` (an ``ecall``, an
       ``ebreak`` and a breakpoint exception inside a stacked handler, each
       returning through both ``mret``, then a preemption with the enable
       cleared). No program emulates a misaligned access, which is an
       exception like the three that run.
   * - HS-2
     - U-mode code jumps into a region whose unlocked PMP entry denies it
       execute, and an interrupt is taken on the first instruction there,
       so ``mepc`` points into the region with MPP at U. The stacked
       ``mret`` fetches the return stream while the hart is still in
       M-mode, which unlocked entries leave alone, and the denied code runs
       in U-mode after the commit.
     - high
     - The return stream is fetched, PMP-checked and looked up in the BTIC
       with the frame's MPP, which comes in the same doubleword as
       ``mepc``.
     - ``stack_hs2_return_fault.S`` (returns from U-mode entries into
       code denied to U, directly and through a jump that the BTIC learned
       in M-mode)
   * - HS-3
     - In slot mode, a slot held during a frame's writes moves to the cycle
       after them. A preemption taken right after the frame, or a chain
       during an ``mret``'s reads, opens the next window at once, and the
       next slot falls inside it too. Two slots are then due in one cycle,
       and one is lost or they land in an order the model cannot know.
     - medium
     - The slot counter counts owed slots and takes them in consecutive
       cycles once no window holds them. *Timing*, section *Owed slots*,
       gives the windows and the largest count, and the model follows
       them.
     - ``stack_hs3_slots.S`` (slot mode on four seeds, a preemption as early
       as the frame check allows at every slot phase, and chains during the
       reads at four or more of the 16 steps) and
       ``ams_slot_counter_checker`` in every simulation (at most two owed
       slots, none taken during a hold, and each taken in the first cycle
       without one). ``stack_owed_slots.S`` owes two slots at once at three of
       the 16 slot phases, and has a slot fall due while an owed one is
       taken at a fourth, on every seed.
   * - HS-4
     - The tenth frame write is checked by the PMP in ``w+10``, when a
       handler's store to a peripheral can be in MEM, where the data side's
       checker runs, so one checker would need two addresses at once. A
       refusal of that write would also be known only in the cycle in which
       the handler's first instruction commits, so the commit and the AXI
       valid would wait on a PMP compare of the same cycle.
     - medium
     - The frame has a PMP checker of its own, and every refusal is held in
       a flop. Nothing commits or goes on the bus before every check of the
       frame is in a flop (HS-6 gives the fixed cycle).
     - ``stack_hs4_pmp_frame.S`` (a locked region refuses each of the ten
       writes in turn, and the handler's first instruction is a peripheral
       store that must never reach the bus) and ``ams_stack_checker`` in
       every simulation (no DTCM request, bus access or commit of the
       handler before the frame's checks are known)
   * - HS-5
     - A U-mode task is interrupted with stacking on, and the vector table
       word has a double error. ``x2`` and ``mscratch`` have already been
       exchanged and ``x2`` lowered when the entry turns into an
       instruction access fault, so the fault handler's plain ``mret``
       returns to the task with ``x2`` inside the machine stack and the
       task's own stack pointer left in ``mscratch``.
     - medium
     - ``x2`` and ``mscratch`` change only for a complete and good frame.
       An entry that turns into an exception for any reason stops the
       frame's writes, leaves both as they were before the entry and sets
       no frame bit, so a plain ``mret`` returns intact.
     - ``stack_hs5_vector_double.S`` (the thread in M-mode, a stacked
       handler, and a U-mode task, each returning with a plain ``mret``),
       ``stack_bad_base.S`` and the assertion of ``ams_stack_checker`` that
       a failed frame leaves ``x2`` and ``mscratch`` as the take found them

The specification added five rules beyond the plan, where the plan left a
choice open or could not be built as written. Each is listed with its
reason.

.. list-table::
   :header-rows: 1
   :widths: 7 37 36 20

   * - id
     - rule
     - reason
     - covered by
   * - HS-6
     - The cycle ``w+10`` of every stacked take freezes the hart while the
       frame's last write is made, so the handler's first instruction
       commits in ``w+11`` at the earliest.
     - The last write's PMP check is made in ``w+10``. The plan let the
       handler's first instruction wait in WB only when it had to, which
       makes a commit depend on a compare of the same cycle and the cost
       depend on the program. A fixed frozen cycle gives one cost for every
       take and a flop for every check.
     - ``stack_hs4_pmp_frame.S``, ``stack_handler_access.S``, the commit
       cycles of every stacking program against the reference model, and
       ``ams_stack_checker`` (the frozen cycle ten cycles after each
       stacked take)
   * - HS-7
     - No load or store of the handler issues in ``w+7`` or ``w+8``, whatever
       its address.
     - The plan delayed only DTCM accesses, but the address is formed in
       EX, so ID cannot tell a DTCM access from the others when it issues.
     - ``stack_handler_access.S`` (loads and stores to DTCM, ITCM and a
       peripheral, each as a handler's first instruction) and
       ``ams_stack_checker`` (no DTCM request of the load-store unit while
       the frame is written)
   * - HS-8
     - The status word also holds the saved level before the entry, and
       ``mstatus.MPIE`` and MPP before the entry (SAVED, PMPIE and PMPP).
     - With only the plan's fields, the ``mret`` of a stacked handler that
       preempted another could not give the outer handler back its own
       MPIE, MPP and saved level. The outer handler's chain decision, and
       any read of those CSRs, would then see what the inner return left.
     - ``stack_nested_c.c`` (C handlers nested three deep by priority),
       ``stack_entry.S`` (every status field away from its reset value) and
       ``stack_hs3_slots.S``
   * - HS-9
     - While the enable is set, an ``mret`` with the frame bit clear never
       tail-chains. It returns, and the waiting source is taken as a new
       stacked entry.
     - A chained handler has no frame of its own, so it would overwrite the
       caller-saved registers of the code that the ``mret`` returns to.
     - ``stack_chain.S`` (an ``ecall`` handler's ``mret`` that returns
       with the enable set, and chains as before with it clear)
   * - HS-10
     - During a stacked ``mret``'s reads the chain condition is decided in
       every cycle on the CSRs, which the reads do not change before the
       commit.
     - The plan let an interrupt that arrives during the reads chain, but
       not on which state. The CSRs hold the handler's state until the
       commit, so the decision waits on no frame word and matches the
       condition of the ``mret``'s first cycle.
     - ``stack_mret_sweep.S`` (an interrupt arriving in every cycle of the
       reads) and ``stack_chain_arrival.S``
