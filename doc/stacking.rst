Register stacking
=================

The stacking sequencer ``ams_stack`` sits beside the trap logic in the back
end, in ``ams_wb_ctrl``. When an interrupt is taken with ``mstack.EN`` set,
it writes a frame of the interrupted code's caller-saved registers,
``mepc``, a status word and ``fcsr`` to DTCM, one whole word a cycle, while
fetch reads the vector table and the handler. When an ``mret`` finds
``mstack.FRAME`` set, the sequencer holds it in WB, reads the frame back and
writes the registers as the words arrive, and the ``mret`` commits once the
last word is in. The frame and the rules that software sees are specified in
*Interface specification*, section *Register stacking*, and every cycle in
*Timing*, section *Register stacking*.

Both harts hold a sequencer, and the checker hart stacks in step with the
main hart. The frame's accesses and restore writes are compared in
the lockstep groups like any other DTCM request and register write.

Entry
-----

In the take cycle ``w`` the sequencer latches the part of the status word
that only exists before the take: the saved level, FRAME, PFRAME, MPIE and
MPP. Everything else it needs is read later, from state that the take has
already updated. The take flushes everything younger than WB in ``w``. WB
then stays empty until the handler's first instruction gets there, and the
hart's DTCM request is free from ``w+1`` on.

In ``w+1`` the base adder forms ``sp0 - 80`` from ``x2``, or from
``mscratch`` for an entry from U-mode, as the commits of ``w`` left them.
``sp0`` must have its low four bits clear, and the whole frame must lie in
DTCM. A bad base stops the sequencer at once, with nothing written.
Otherwise it writes ``x2`` through write port 0 of the register file, which
nothing else uses while WB is empty, and ``mscratch`` through the CSR write
path for an entry from U-mode. The handler's first instruction then reads
the new ``x2`` like any other register.

The sequencer then writes DW0 to DW9, one a cycle. Its data path,
``ams_stack_frame``, holds the select and the code. Because the register
file is built from flops, a fixed select picks the two registers of each
doubleword without an issue read port. A 64-bit SECDED encoder adds the
check bits, and each write is a whole DTCM word with no read before it. The
write goes out on the hart's own DTCM data request, which the arbiter grants
ahead of the slave port outside its slot and ahead of the scrubber. Slots
are held for the whole frame, and every write is made in its cycle. The
registers cannot change under the select, because no handler instruction
commits before ``w+11``.

Each write is checked as a machine-mode store by two PMP checkers in the
sequencer, one for each word of the doubleword. They read the same
``pmpcfg`` and ``pmpaddr`` registers as the data side's checker, and keeping
them apart from it keeps the frame's addresses off the load-store unit's
path. A refusal gates the write in its cycle and is kept in a flop, and the
sequencer makes no further write.

The frame check cycle
~~~~~~~~~~~~~~~~~~~~~

The last write, DW9, is checked in ``w+10``. If the handler's first
instruction could commit there, the commit and the AXI master's valid would
wait on a PMP compare made in the same cycle. We freeze the hart in ``w+10``
instead, for every stacked take, as a slot would, while the sequencer itself
goes on and makes the write. By ``w+11`` every check is in a flop, and the
commit logic only has to look at the flops of a bad base and of a refused
write.

The handler's loads and stores wait for the frame too, because the frame
owns the hart's DTCM request until ``w+10``. ID cannot tell DTCM from the
other regions, since the address is formed in EX. Every load and store
waits, whatever it reaches. The wait is a fixed number of cycles
that the reference model applies as well. *Timing*, section *Stacked
entry*, gives it with the other cycles of the entry.

A failed frame
~~~~~~~~~~~~~~

When the frame fails, WB takes a store access fault in ``w+11`` instead of
the commit. In the same cycle the sequencer writes the old ``x2`` back
through write port 0 and, for an entry from U-mode, the old ``mscratch``
through the CSR path. The CSR file sets FRAME and PFRAME as for a trap that
does not stack. An instruction could only see the early ``x2`` by
committing, or through the debug port while halted, and neither can happen
before ``w+11``. The architecture therefore sees ``x2`` change only for a
good frame.

A bad vector table entry is found in ``w+3`` as without stacking. The
sequencer then stops after DW2 and puts ``x2`` and ``mscratch`` back in
``w+3``, while the CSR file takes the instruction access fault. The frame
check cycle and the wait of loads and stores stay, to give every stacked
take the same shape.

Unstacking
----------

An ``mret`` with FRAME set that does not chain in its first WB cycle ``m``
flushes everything younger, and the sequencer holds it in WB. The base is
``x2`` as it stands in ``m``, checked as on entry. The sequencer then
requests DW0 to DW9, one a cycle, each checked by its PMP checkers as a
machine-mode load. The SECDED decoder of ``ams_stack_frame`` corrects each
word in the cycle it returns. The sequencer registers the word and reports
an error on the DTCM error report as the load-store unit does. A corrected
error costs no cycle and is captured, counted and queued for a scrub like a
load's.

Once DW0 is in its register, its ``mepc`` goes to fetch as a redirect, and
the return stream is fetched while the other words arrive. The frame's MPP
goes to fetch with it and replaces the hart's privilege for the fetch PMP
check and the BTIC hit check of that stream until the ``mret`` commits or
chains. Fetching with the handler's M-mode would let code that the PMP
denies to U-mode through unflagged. DW1 to DW8 are written into the
register file through its two write ports, two registers a cycle, which
keeps up with one doubleword a cycle from DTCM. The CSRs keep their values
until DW9 is in. The commit then sets ``mepc``, ``mstatus``, the privilege,
both levels of the interrupt controller, ``mstack``, ``fcsr``, ``x2`` and,
for a return to U-mode, ``mscratch``, all in one cycle. *Timing*, section
*Stacked mret*, gives the cycle of every read, write and the commit.

The chain condition is evaluated in every cycle that the ``mret`` holds WB.
It depends only on CSRs that the reads leave alone and on the controller's
``chain_o``. A source that arrives during the reads chains as soon as the
controller offers it. The sequencer then stops, writes nothing
in that cycle, and the chain proceeds as from a plain ``mret``. A chain wins
over a read fault due in the same cycle.

A refused read is not made and stops the requests. After an uncorrectable
error the request already made for the next word still completes and reports
its corrected errors, and nothing later is requested. Either way, no
register of the failing word or a later one is written, and WB takes a load
access fault in the cycle the word would have been written. ``x2``,
``mscratch`` and the frame stay as they are. The fault handler's plain
``mret`` returns to the stacked ``mret``, which then reads the frame again.

Slots and windows
-----------------

A slave slot cannot fall inside an entry or a stacked ``mret`` without
moving a cycle that the timing rules fix. The slot counter therefore holds
every slot due inside a window and owes it. Without stacking a window holds
at most one slot, which is taken in the cycle after it. With stacking,
windows can follow one another without a free cycle, as when a stacked
``mret``'s reads end in a chain, and such a run can hold two slots. The
counter keeps a count of owed slots and takes them one a cycle, in
consecutive cycles, once no window holds. A slot due while owed ones are
taken adds to the count. The rule, the runs of windows and the largest count
are in *Timing*, section *Owed slots*.

Debug and resets
----------------

Halts are held back while the sequencer writes or reads a frame, to keep the
debug register port away from it. A halt that waited is taken once the
frame is checked, or after the ``mret`` commits, faults or chains. The
sequencer is reset with the hart. A core reset in mid-frame leaves the words
already written in DTCM and writes nothing more, while the arbiter and DTCM
run on. A system reset runs the initializer as always.

Verification
------------

``ams_stack_checker`` is bound into ``ams_backend`` in every simulation and
asserts the sequencer's rules, as *Back end*, section *Checks*, lists them.
``ams_slot_counter_checker`` keeps the owed count in range. In every
top-level run, ``ams_stack_frame_checker`` checks every frame doubleword
against the register and CSR values after the take. It is the simulator form
of the stacked take's proof (*Formal proofs*, section *Stacked interrupt
entry*).

The reference model carries every cycle of *Timing*, section *Register
stacking*, and the top-level testbench compares every commit and its cycle
with it. The directed programs in ``dv/tests/cases/stack`` check the frame's
contents and the restored state against values worked out from the
specification. They cover each case of *Design review*, section *Hardware
register stacking*.
