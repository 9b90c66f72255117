Back end
========

The back end takes instructions from the two fetch slots and runs them through
ID, EX, MEM and WB in two pipes. Nothing below ID ever stalls for TCM code, so
every cost in the timing page is decided in ID, by ``ams_issue``, except the
wait of a peripheral access. The stages are registered per pipe, and every
stage register, the scoreboard and the release counter hold while
``freeze_i`` is high. ``freeze_i`` is high in a slot cycle and while a
peripheral access in WB waits for its response.

===================  ============================================================
module               contents
===================  ============================================================
``ams_backend``      boot redirect and cycle count, fetch redirects, slave write
                     refetch, issue, register file, divide and ``wfi`` hold of
                     issue, the FPU ports, and the stage modules below
``ams_id_stage``     decoders, exceptions found in ID, register read addresses
``ams_issue``        pairing, scoreboard, store rule, frozen cycles, release rule
``ams_ex_stage``     EX registers, bypass, ALUs, branch and ``jalr`` resolve,
                     load-store unit and its PMP check, multiplier, divider,
                     MEM registers
``ams_ex_bypass``    operand select for one source register in EX
``ams_mem_wb``       load data and access faults in MEM, WB registers,
                     peripheral access and its wait
``ams_wb_ctrl``      commit, CSR file, debug and interrupt entry, the stacking
                     sequencer, and the debug register port's use of the CSR
                     port and write port 0
``ams_wb_commit``    commit order, exceptions, interrupt take and tail chain,
                     ``wfi``, trap and WB redirect, register write, counters,
                     BTIC notices and commit trace
``ams_irq_entry``    bad vector table entry and failed frame as traps, slot hold
                     from the take to the handler's issue, or to the frame
                     check cycle of a stacked entry
``ams_stack``        stacking sequencer: frame base and its checks, the
                     frame's own PMP check, frame writes and reads, ``x2`` and
                     ``mscratch``, restore writes and the return redirect
``ams_stack_frame``  doubleword select and SECDED encoder of the frame writes,
                     decoder of the frame reads
``ams_backend_pkg``  stage register types
``ams_debug``        halt, resume and step state, debug CSRs, register access
                     port and breakpoint comparators (``rtl/debug``, see
                     *Debug*)
===================  ============================================================

Stages
------

==========  ==================================================================
stage       work
==========  ==================================================================
ID          decode both slots, pair, check the scoreboard and the release
            rule, read five registers, issue into the EX registers
EX          bypass, two ALUs, branch and ``jalr`` resolve in pipe 0, address
            add and TCM request in pipe 1, multiplier operands, divider start
MEM         load data from the load-store unit, store write, multiplier
            stage 1
WB          multiplier stage 2, CSR access, peripheral access, commit, traps
            and interrupts, register write
==========  ==================================================================

The EX, MEM and WB registers are held in pipe order, not slot order. Each
entry carries a ``slot_b`` bit, and WB uses it to put the older instruction
in ``lane0`` of the commit trace.

Pairing and pipe assignment
---------------------------

Slot A issues when the stream is released, the cycle is neither frozen nor a
redirect cycle, no divide is in flight, its source registers are ready and
the store rule allows it. Slot B joins it under the pairing rules of the
timing page. An instruction with an instruction access fault is decoded as
``CLASS_ILLEGAL`` with no register enables, so it issues alone and does
nothing until it traps in WB. A jump that the PMP refused comes with its
prediction bit set, because fetch predicts from the bytes as read and has
already gone on at the target. Issue then loads the release count as for any
predicted-taken transfer, so the target's stream is released as after a
transfer and is flushed when the jump traps in WB.

Branches and jumps go to pipe 0 and memory ops to pipe 1. The multiplier and
the divider take their operands from the pipe their instruction lands in.
Everything else sends slot A to pipe 0, so instructions that issue alone
(CSR, system, fences) always sit in pipe 0. For example ``lw`` in slot A with
a forward ``beq`` in slot B puts the load in pipe 1 and the branch in pipe 0.

Scoreboard
----------

Each register has a two-bit count of the cycles left before a reader may
issue. Issue loads it with the producer's use latency and every cycle except
a slot cycle counts it down, so a reader issues no earlier than ``p + 1 + L``.

==================================  =======
producer                            latency
==================================  =======
ALU, ``lui``, ``auipc``, link       0
load                                1
multiply, CSR read                  2
float op but fdiv.s and fsqrt.s     2
divide, fdiv.s, fsqrt.s             0, issue is blocked while it runs
==================================  =======

A younger producer of the same register overwrites the count, and WB writes
in program order, so write-after-write needs nothing else. Entries left by
flushed instructions are never cleared. They run out before the first
instruction of the new stream can issue, because every redirect costs at
least three cycles and the longest latency is two.

Bypass network
--------------

Registers are read in ID and written at the end of WB, without write-through.
EX picks each operand from the youngest match among these sources:

#. the MEM stage registers (ALU result or link),
#. the WB stage registers (ALU result, or the load data captured at the end
   of MEM),
#. a register of last cycle's two write-back values,
#. the value read in ID.

The scoreboard keeps a value that is not ready yet (a load in MEM, a multiply
or CSR read in WB) from being selected. The two pipes of one stage never
write the same register, because slot B may not write slot A's ``rd``.

Release rule
------------

``ams_issue`` keeps a three-bit count of the unfrozen cycles still needed
before the current stream may issue. It is loaded at the anchor and counts
down in every unfrozen cycle after it, and slot A may issue only at zero.

========================================  ============================  =======
event                                     loaded at the end of          value
========================================  ============================  =======
hart start                                reset                         3
predicted-taken transfer issued           its issue cycle               2, or 0
                                                                        on a
                                                                        BTIC hit
EX redirect (mispredict, ``jalr``)        its EX cycle                  3, or 4
                                                                        if EX is
                                                                        frozen
WB redirect                               its WB cycle                  3
interrupt entry or tail chain             its WB cycle                  6
slave write into ITCM                     the first unfrozen cycle      2
                                          after the write
========================================  ============================  =======

The EX redirect is known one cycle after its anchor (the issue cycle), so
that cycle is counted at once unless it is frozen. A slave write is anchored
at its own cycle, but the count is loaded in the first unfrozen cycle after
it, which already counts, so it loads 2. Priority is WB, then EX,
then a new transfer, because a flushed group may have issued a transfer in
the same cycle. The BTIC hit bit comes from the transfer's own fetch slot.
Without frozen cycles this gives the target of a ``jal`` three cycles after
it, of a mispredict or ``jalr`` five cycles after it, the trap handler
four cycles after the WB cycle, and an interrupt handler seven cycles after
the take, which leaves room for the vector table read.

Frozen cycles
-------------

An ITCM access that the load-store unit starts in EX (``ex_itcm_o`` with a
live, unkilled op) freezes the next cycle, and a store also the one after.
Two flops hold the freezes still due. A WB redirect clears them, because the
instruction behind them is flushed. An op killed in EX never reaches the
load-store unit, so it freezes nothing. In a frozen cycle nothing issues and
the release count stands still, while the pipeline below ID runs on.

Redirects and kills
-------------------

All redirects leave through one flop, ``fetch_redirect_o``. Its next value is
chosen in this order: the boot redirect, a WB redirect, an EX redirect. In the
cycle it is valid nothing issues. The redirect of an interrupt entry or tail
chain names the vector table entry and raises ``fetch_vector_o`` beside it,
so that fetch reads the handler address first (see *Interrupts*).

A store into ITCM is a WB redirect to the instruction after it. The load-store
unit finds the ITCM address only in EX, after the store issued, so a partner
may have joined it in slot B. That partner is dropped in WB without
committing or trapping and is fetched again, as is everything younger. A
divide in that slot is abandoned.

A slave write into ITCM (``slave_write_i``, from the slave port) makes the
hart refetch from its next commit point, as a WB redirect anchored at the
cycle of the write. The write usually comes in a frozen slot cycle, so the
redirect to the pc after the last commit (kept in ``commit_pc_q``) is set in
that cycle, as the boot redirect is. In the first unfrozen cycle after it the
back end commits nothing, flushes WB, MEM and EX and drops a waiting divide.
That cycle already counts for the release rule, so the count starts at 2, and
the first instruction of the new stream issues in the fourth cycle after the
write when no other cycle is frozen. An interrupt taken in that cycle wins
over the refetch. WB then commits as at any take (``hold`` of
``ams_wb_commit`` stays low), MEM and EX are flushed, and the count is the
entry's 6.

A peripheral access in WB may already be on the bus, so a slave write that
finds one there, from its first WB cycle until it commits, does not redirect
at once. The access commits in its response cycle, and the refetch leaves in
that cycle as an ordinary WB redirect to the pc after that cycle's last commit
(``refetch_after_i`` of ``ams_wb_commit``), with a count of 3. A trap, a take
or a debug entry in that cycle redirects instead. The pc after each instruction in program
flow, branch and ``jalr`` targets included, runs down pipe 0 beside the stage
registers for this.

An EX redirect is raised by a ``jalr`` or by a branch whose outcome differs
from ``pred_taken``. It kills slot B of its own group in EX, including that
op's TCM request, and the group issued in the same cycle never enters EX. A
WB redirect flushes MEM and EX, stops a store in MEM from writing
(``mem_kill_i``) and keeps the group in ID out of EX.

Commit and traps
----------------

WB takes the older instruction first. It commits unless it carries an
exception, and the younger one commits only if the older one did and it has
no exception of its own. The first exception in program order is taken as a
trap, and everything behind it is dropped. Exceptions are found in three
places:

==========  =================================================================
stage       exceptions
==========  =================================================================
ID          instruction access fault (``mtval`` is ``pc`` or ``pc + 2``),
            illegal encoding
EX          load or store misaligned, access fault outside the TCMs and
            peripheral space
MEM         uncorrectable TCM error on a load or a store's read, PMP refusal
            of a load or a store
WB          illegal CSR access, ``mret`` or ``wfi`` in U-mode, ``ecall``,
            ``ebreak``, error response to a peripheral access
==========  =================================================================

A breakpoint comparator that matches in ID replaces the instruction the same
way as an access fault, before the fault is looked at. The exception entry
carries a ``debug`` bit for the two stops that enter debug mode instead of
trapping: an ``ebreak`` with ``dcsr.ebreakm`` or ``ebreaku`` set, found in
WB, and a comparator with the debug action. Such an instruction stops like
one with an exception, but the CSR file sees no trap.

An instruction carries at most one of them, since faulting and illegal
instructions do nothing else, so the priority order of the timing page holds.
A trap caused by an uncorrectable error raises ``ecc_uncorrectable_o`` in the
trap cycle. ``ams_top`` registers it, so the top-level port pulses one cycle
later.

Instructions that issue alone are always in pipe 0, so the CSR port is driven
from pipe 0's WB entry. ``mret``, ``fence.i``, a store into ITCM and a CSR
write that ``ams_csr`` flags as refetching give a WB redirect to ``mepc`` or
to the next instruction. ``fence`` retires as a no-op, and ``wfi`` waits in WB
(see *Interrupts*).

Peripheral accesses
-------------------

A load or store that the load-store unit finds in peripheral space
(``ex_periph_o``) makes no TCM access. Its MEM entry is marked ``periph`` and
keeps the data privilege in ``priv_m``. In WB it is presented on
``periph_req_o`` unless it or the older instruction of its pair carries an
exception. Until the port offers the response (``periph_rsp_i``) the back end
raises ``periph_stall_o``, which ``ams_core`` adds to ``freeze_i`` for fetch
and for the back end, so the whole hart holds as in a slot cycle. In the
response cycle WB sees the entry through ``wb_view``: a load's ``result`` is
the bus data taken from its lanes and extended, which also feeds the EX
bypass, and an error response becomes a load or store access fault with
``mtval`` the address. The commit rules are then the usual ones, and
``periph_ack_o`` tells the port that the response was taken. *AXI4 master
port* describes the bus side.

Interrupts
----------

The controller ``ams_irq`` sits in ``ams_core`` beside the back end. The cycle
rules of an entry are given in the interrupt controller page, and this section
says where the back end implements them.

``ams_wb_commit`` decides a take from flops only: the controller's ``req_o``,
the enables from the CSR file (``mie.MEIE``, and ``mstatus.MIE`` or U-mode),
and the WB stage registers, which say whether an mret or a write to a
controller CSR is in WB. Either one keeps the take out of its cycle only in
M-mode and without an exception of its own, and the write only with a number
that the controller decodes (``irq_csr_hit_i``). For these instructions that
is exactly legality, so a legal mret or controller write blocks the take and
an illegal one never does. The back end forms the condition from the privilege
and the decode itself instead of waiting for the CSR file's legality check,
and the freeze does not enter either, so the same signal, ``slot_hold_o``, can
hold off a slot in the take cycle itself. The take happens when that decision
is true and the cycle is not frozen. While a peripheral access waits, the slot
hold stays low, because the take can only come in the response cycle. It keeps
the commits of the cycle, clears the trap of an instruction with an exception,
and hands the CSR file an interrupt trap with ``mepc`` taken from the pc after
this cycle's commits (``commit_pc_o``). The redirect goes to the controller's
vector address with ``fetch_vector_o`` set, the release count is loaded with
6, and ``irq_window_q`` keeps ``slot_hold_o`` high for the seven cycles after
the take.

An mret in WB chains when the CSR file says it would return with interrupts
enabled and the controller shows ``chain_o``. The mret commits, and the CSR
file gets ``mret_i`` and ``chain_i`` together, which leave ``mepc`` alone and
write ``mcause`` and ``mtval`` as for an entry. The redirect, the release
count and the slot hold are those of a take.

Fetch reports the vector read in the third cycle after the redirect with
``vector_done_i`` and the address it sends IF1 to, the handler or ``mtvec``.
That address becomes ``commit_pc_q``, so a slave write that refetches after
the entry finds the handler. A bad entry (``vector_fault_i``) reuses the CSR
file's trap inputs in that cycle to write ``mcause`` 1 and the entry address to
``mtval``. An uncorrectable error raises ``ecc_uncorrectable_o`` in that
cycle, ``w+3`` of a take in ``w``, and the top-level port pulses in ``w+4``.

A ``wfi`` in EX, MEM or WB blocks issue like a divide. In WB it keeps the WB
stage registers until ``wake_o`` is high or a take is due, and
``sleep_o`` is high meanwhile. It then commits and redirects to the next
instruction, unless the take replaces that redirect.

The controller's CSRs, 0xBC0 to 0xBDF, are read and written through
``ams_csr``. It marks an access illegal when the controller's ``csr_hit_o`` is
low, computes the new value from the operation as for any CSR, and passes the
committed access on. ``mip.MEIP`` reads ``req_o``. The controller also gets
``mret_i`` for every mret and ``exception_i`` for every exception taken at
WB.

Register stacking
-----------------

``ams_stack`` sits in ``ams_wb_ctrl`` beside the CSR file. Its operation is
described in *Register stacking*, and this section says how the back end
connects it.

* The register file hands the sequencer its flops (``regs_o``), so the frame
  select uses no read port.
* The back end passes the sequencer's DTCM request to ``dtcm_req_o`` when it
  is valid and the load-store unit's otherwise, and the same for the error
  reports. The two never meet, because no load or store is in EX or MEM
  while the sequencer uses DTCM.
* The sequencer writes ``x2`` and the restored registers through the two
  write ports, which WB leaves free while it is empty or holds the ``mret``.
* Until the frame's first eight doublewords are written, up to ``w+8``,
  ``mem_hold_i`` of ``ams_issue`` keeps every load and store from issuing,
  so the first DTCM request of the handler comes after the frame check
  cycle.
* The frame check cycle (``frame_freeze_o``) is added to ``freeze_i`` for
  the stage registers, the scoreboard and the release count, and
  ``ams_core`` adds it for fetch and the FPU. The sequencer itself runs on
  the hart's own freeze, so it makes the last write in that cycle.
* A stacked ``mret`` stays in WB through ``wb_hold_i`` of ``ams_mem_wb``,
  which also holds a waiting ``wfi``, and issue is blocked behind it like
  behind a divide. Once DW0 is in, fetch gets the redirect to the frame's
  ``mepc`` and, in place of the hart's privilege, the frame's MPP until the
  ``mret`` commits or chains.
* At the commit the CSR file takes ``mepc``, the status word and ``fcsr``
  from the sequencer (``stack_restore_i``), and the controller takes both
  levels (``irq_restore_o`` with ``irq_restore_level_o`` and
  ``irq_restore_saved_o``). ``irq_saved_level_i`` gives the sequencer the
  saved level for the status word.
* ``ams_irq_entry`` takes a failed frame through the CSR file's trap inputs
  as a store access fault. That redirect is taken even in a cycle in which
  a slave write's refetch is due.

Debug
-----

``ams_debug`` sits beside the CSR file, and *Debug* gives the rules seen from
outside. ``ams_wb_commit`` takes a debug entry in an unfrozen cycle, outside a
slave refetch, for one of two reasons. The first is a pending halt (the
registered request, or the end of a step), which is decided from flops and
waits while an ``mret`` is in WB or ``irq_window_q`` runs. The second is a
stop with the ``debug`` bit. An entry keeps the commits of the cycle like an
interrupt take, drops a trap, abandons a divide and redirects to the pc after
the commits, which becomes ``dpc``. A pending halt blocks the interrupt take
in the same cycle, so ``slot_hold_o`` stays low then.

While the hart is halted ``ams_issue`` gets ``debug_hold_i``, and during a
step ``single_i`` keeps slot B back and ``debug_hold_i`` rises once slot A has
issued. A resume is a WB redirect to ``dpc`` that also writes ``dpc`` into
``commit_pc_q``, so a slave refetch right after it finds the right place.

The register access port takes read port 0 and write port 0 of the register
file and the CSR port while the hart is halted, selected by a flop of
``ams_debug``, so no instruction path sees the muxes switch.

BTIC notices
------------

The BTIC in the fetch unit follows the committed program, so WB tells it what
commits. The ``btic_hit`` bit of each instruction runs down the pipe beside
the stage registers.

==================  ===========================================================
output              meaning
==================  ===========================================================
``btic_commit_o``   a predicted-taken transfer that was offered with
                    ``btic_hit`` clear commits and was not mispredicted. Its
                    pending fill is marked committed, and it writes its entry
                    once it is also released and closed (see *Fetch path*).
``btic_discard_o``  an EX or WB redirect in this cycle. Every fill that is not
                    released is dropped.
``btic_flush_o``    ``fence.i`` or a store into ITCM commits. The BTIC clears
                    every valid bit and every fill.
==================  ===========================================================

A predicted-taken branch that resolves not taken raises an EX redirect, so
its fill is dropped, and it is neither a hit nor a miss. ``mbticsel`` and
``mbtictag`` live in the CSR file, which drives the selected index, the
``mbtictag`` write and its value to fetch and reads the entry back from it.

Divide
------

A divide starts the divider in its EX cycle ``s = p + 1``. It passes MEM and
WB like any instruction, then waits in a register of its own until
``done_o`` in ``p + 18``, when it commits alone in ``lane0`` and writes
through pipe 0's port. Issue is blocked while a divide sits in EX, MEM, WB
or the waiting register, so the next instruction issues in ``p + 19``. A
divide ends its group. A divide killed in EX never starts, and one that a WB
redirect flushes in MEM, or in WB behind a trapping older instruction, is
dropped with ``abort_i``. An interrupt taken while a divide sits in MEM, WB or
the waiting register drops it the same way, and ``mepc`` then points at the
divide, which runs again after the mret.

Float ops
---------

The FPU ``ams_fpu`` is a unit of its own in ``ams_core``, next to the back
end, and the back end drives it the way it drives the multiplier and the
divider. A pipelined float op (``CLASS_FPU``) enters the unit in EX with the
bypassed operands of the pipe it landed in and its resolved rounding mode,
and the unit returns the result and flags combinationally in the op's WB
cycle. WB writes the result through that pipe's register port, as for a
multiply. fdiv.s and fsqrt.s (``CLASS_FPU_ITER``) start the unit's iterative
part in EX and from then on follow every rule of the divide above: they end
their group, block issue, wait in the divide's register, commit alone
through pipe 0's port when ``fpu_iter_done_i`` comes, and are dropped with
the same abort.

A pair holds at most one float op. A multiply-add reads its third operand
through a fifth register read port, which serves slot A when slot A holds a
multiply-add and slot B otherwise. One EX register keeps the value, and it
passes the same bypass as ``rs1`` and ``rs2``.

The decoder keeps the rm field as encoded. ID makes an op with rm 111
illegal when ``frm`` holds 5, 6 or 7, and issue holds every float op with
rm 111 while a CSR instruction that writes ``frm`` or ``fcsr`` is in EX, MEM
or WB. ``frm`` in ID is then the value that all older instructions wrote,
and it cannot change before the op reaches EX, where 111 is replaced by it.
For example, ``csrw frm, a0`` that issues in cycle ``c`` lets a ``fadd.s``
with rm 111 issue in ``c+4``.

A committing float op ORs its flags into ``fflags`` in its commit cycle, and
a flushed one leaves no flag.

==================================  =========  ======================================================
port of ``ams_backend``             direction  meaning
==================================  =========  ======================================================
``fpu_valid_ex_o``                  out        a pipelined float op is in EX
``fpu_op_ex_o``, ``fpu_rm_ex_o``    out        its operation and resolved mode
``fpu_a_ex_o`` to ``fpu_c_ex_o``    out        rs1, rs2 and rs3 after the bypass
``fpu_valid_wb_i``                  in         an op is in WB (read by the checker only)
``fpu_result_wb_i``                 in         result of the op in WB
``fpu_flags_wb_i``                  in         flags of the op in WB
``fpu_iter_start_o``                out        fdiv.s or fsqrt.s starts, as the divider's ``start_i``
``fpu_iter_sqrt_o``                 out        the started op is fsqrt.s
``fpu_iter_rm_o``                   out        its resolved mode
``fpu_iter_a_o``, ``fpu_iter_b_o``  out        rs1 and rs2 after the bypass
``fpu_iter_abort_o``                out        drop the op in flight, as the divider's ``abort_i``
``fpu_iter_busy_i``                 in         the unit runs (read by the checker only)
``fpu_iter_done_i``                 in         result ready, 17 moving cycles after the start
``fpu_iter_result_i``               in         result
``fpu_iter_flags_i``                in         flags
==================================  =========  ======================================================

Start and cycle count
---------------------

The boot redirect is set from a flop in the cycle after ``start_i`` is first
high, and that cycle is cycle 0. The ``cycle`` field of the commit trace and
``run_i`` of the CSR file both start there, and ``cycle`` counts every clock
from then on, frozen cycles included. With the hart start anchor at cycle -1
the first instruction issues in cycle 3 and commits in cycle 6.

Counters and trace
------------------

==================  ===========================================================
output              source
==================  ===========================================================
``retire_cnt``      committed lanes, plus a finishing divide
``btic_miss``       the same condition as ``btic_commit_o``, and also a
                    transfer that hit and commits with ``refetch_after_i``
``ex_redirect``     committed mispredicts and ``jalr``
``ecc_corrected``   ``ecc_corrected_i`` as it comes
``slot_used``       ``slot_used_i`` from ``ams_top``: a slot cycle in which the
                    slave port was granted either TCM
==================  ===========================================================

A retiring store fills the trace's memory fields with its byte address, the
strobe of its bytes within the aligned word and the data shifted into those
bytes. Other bytes of ``mem_wdata`` are zero.

Checks
------

``ams_backend_checker`` watches ``ams_backend`` in simulation. It is bound
into ``ams_core``, which holds ``FETCH_QUEUE_DEPTH``. It asserts that the
two trace lanes are in program order, that nothing commits in a frozen
cycle, that nothing issues in a redirect cycle, in a frozen cycle or while a
divide is in flight, that a finishing divide finds WB empty, that the two
write ports never name one register, that pipe 1 never holds a branch or an
instruction that issues alone, and that ``pred_taken`` from fetch follows
the static rule. It also asserts that from the release on, until the next
redirect, slot 0 holds an instruction in every cycle in which issue is not
held by a frozen cycle or a divide. That rule holds from the default queue
depth up. A queue of two packets cannot keep two 32-bit instructions a cycle
flowing, so the checker leaves this assertion out at the proof sizes.
``ams_issue_checker`` adds the invariants of the issue control itself.
``ams_stack_checker`` asserts the sequencer's rules: ten frame writes at
consecutive addresses from ``w+1`` unless a fault stops them, the frame
check cycle in ``w+10``, no DTCM request, bus access or commit of the
handler while the frame is written or its fault is pending, ``x2`` and
``mscratch`` put back after a failed frame, and an ``mret``'s reads in order
and complete before its commit unless a chain or a fault ends them. All
three are listed in ``rtl/core/backend_checkers.f``.

The unit test in ``dv/unit/issue`` (``make test-issue``) drives ``ams_issue``
with random fetch slots, slot cycles, redirects and ITCM accesses and
compares every issue decision and pipe choice with a model that keeps
absolute ready cycles per register and counts unfrozen cycles from the
anchor, as the timing page states the rules.
Its random redirects do not include the interrupt entry's count of 6. That
count is checked in the hart by ``ams_irq_entry_checker``, which asserts that
every handler issues seven cycles after its take or chain, and by the
interrupt programs of the top-level suite.
