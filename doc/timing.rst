Timing
======

Every instruction's cost in Amidships-MCU is a fixed number that follows from
the program alone. This page gives the rules that fix it. The reference model
applies exactly these rules, and the testbench compares the cycle in which every
instruction commits, as well as every value read from ``mcycle``. The timing
rules hold at the default sizes. The proof sizes serve the proofs; with a queue
of two packets instructions can issue later than these rules give.

Cycles and stages
-----------------

Cycles are numbered from the hart's first fetch cycle, which is cycle 0. That
is the first cycle in which the TCM initializer has finished and the hart's
reset has been released (see the reset section of the interface
specification). ``mcycle`` reads as the cycle number unless software writes or
inhibits it.

An instruction that *issues* in cycle ``c`` is in EX in ``c+1``, in MEM in
``c+2`` and in WB in ``c+3``, where it commits. Nothing below ID stalls for
TCM code, so these offsets hold for every instruction except the divide,
``fdiv.s`` and ``fsqrt.s`` (which commit in ``c+18``), peripheral accesses (see *Peripheral
accesses*) and an ``mret`` that reads a frame (see *Stacked mret*). Traps
are taken in WB.

Issue groups
------------

ID looks at the two oldest instructions that the fetch unit offers, slot A
(older) and slot B. Slot A issues when all of these hold:

* it is available and its stream has been released (see below);
* its source registers are ready (see use latencies);
* the cycle is not frozen and no divide, ``fdiv.s`` or ``fsqrt.s`` is
  running;
* it is not a load or store in the cycle right after a store issued.

Slot B issues together with slot A when slot A issues and also:

* slot A is not one of the instructions that issue alone, and neither is
  slot B. These are CSR instructions, ``fence``, ``fence.i``, ``ecall``,
  ``ebreak``, ``mret``, ``wfi``, illegal instructions and instructions that
  carry an instruction access fault;
* slot A does not end its group. A predicted-taken transfer (``jal``,
  ``c.j``, ``c.jal``, backward conditional branch), a ``jalr`` (``c.jr``,
  ``c.jalr``), a divide or remainder, ``fdiv.s`` and ``fsqrt.s`` end their
  group;
* the pair holds at most one load or store, at most one multiply or divide,
  at most one branch or jump, and at most one float instruction (a float
  instruction counts as none of the others);
* slot B neither reads nor writes the register that slot A writes
  (``x0`` excepted);
* slot B's own source registers are ready and the store rule above allows it.

The first instruction of a new stream is always a slot A, because every
redirect ends the group that caused it.

Use latencies
-------------

A result has use latency ``L`` when an instruction that reads it can issue no
earlier than ``p + 1 + L``, where ``p`` is the producer's issue cycle. All
operands, store data included, are read in EX.

========================================================  ================
producer                                                  use latency
========================================================  ================
ALU, ``lui``, ``auipc``, ``jal`` and ``jalr`` link        0
load from ITCM or DTCM                                    1
multiply (``mul``, ``mulh``, ``mulhsu``, ``mulhu``)       2
CSR read (the old value written to ``rd``)                2
divide and remainder                                      18, and nothing issues in ``p+1`` to ``p+18``
every float instruction but ``fdiv.s`` and ``fsqrt.s``    2
``fdiv.s`` and ``fsqrt.s``                                18, and nothing issues in ``p+1`` to ``p+18``
========================================================  ================

A divide, ``fdiv.s`` or ``fsqrt.s`` that issues in cycle ``p`` commits in
``p+18`` and the next instruction issues in ``p+19`` at the earliest.

Frozen cycles
-------------

Some cycles stop issue because a data access takes the ITCM from fetch. A load
to ITCM that issues in cycle ``c`` freezes cycle ``c+2``. A store to ITCM
freezes ``c+2`` and ``c+3``, since its read and its write each take a cycle.
No instruction issues in a frozen cycle. An access that is killed in EX by an
older redirect in its own group, that is misaligned, or that lies outside the
address map makes no access and freezes nothing. The PMP checks a data
access in MEM, after its read, so an access that the PMP refuses freezes like
any other (a refused store freezes its two cycles but writes nothing). Once a
WB redirect happens in cycle ``w``, every freeze due after ``w`` is cancelled,
because the instruction behind it is flushed.

Data accesses to DTCM freeze nothing.

A slave slot freezes the whole hart instead: in a slot cycle no pipeline
register moves, no instruction issues or commits, and only ``mcycle`` and the
event counters count. A slot cycle is a frozen cycle for the release rule.
Slots are the cycles in which the slot counter reads 15, in slot mode, and in
strict mode while the slave port holds an ITCM write or the read of a partial
ITCM beat, and the owed slots of section *Owed slots*. The frame check cycle
of a stacked entry freezes the whole hart in the same way (section *Stacked
entry*).

The stage offsets on this page count only the cycles in which the hart moves.
A slot cycle, or a cycle in which a peripheral access holds the hart, leaves
every instruction where it is, and a data-access freeze that would fall on it
falls on the next cycle in which the hart moves instead. For example, when an
ITCM load issues in ``c-1`` and ``c+1`` is a slot, the load's freeze falls in
``c+2``, so a ``jal`` that issues in ``c`` and misses sees both ``c+1`` and
``c+2`` frozen and its target issues in ``c+5``. When the load issues in ``c``
instead, it is in EX in ``c+2`` and freezes ``c+3``.

Release rule and redirect costs
-------------------------------

Every redirect starts a new stream. Its first instruction may issue in cycle
``t`` only when at least ``K`` unfrozen cycles lie strictly between the anchor
cycle ``a`` and ``t``.

==========================================  ===================================  ====
redirect                                    anchor ``a``                         K
==========================================  ===================================  ====
predicted-taken transfer, BTIC hit          issue cycle of the transfer          0
predicted-taken transfer, BTIC miss         issue cycle of the transfer          2
EX redirect (mispredict, every ``jalr``)    issue cycle of the branch or jalr    4
WB redirect (trap, ``mret``, ``fence.i``,   WB cycle of the instruction          3
refetching CSR write)
hart start                                  cycle -1                             3
==========================================  ===================================  ====

Without frozen cycles this gives the familiar costs. A jal that issues in
cycle ``c`` is followed by its target in ``c+3`` (2 cycles lost), a
mispredicted branch or a jalr by its target in ``c+5`` (4 cycles lost), and a
trap taken in WB cycle ``w`` by the handler's first instruction in ``w+4``.
The first instruction of the program issues in cycle 3.

A conditional branch that the static rule predicts correctly costs nothing
beyond its own issue slot. A forward branch that is taken, or a backward branch
that is not taken, is a mispredict. Whether a predicted-taken transfer hits
the BTIC follows from the program alone (next section).

Note that frozen cycles count for every kind. A jal that issues in cycle
``c`` after an ITCM load issued in ``c-1`` sees ``c+1`` frozen, so its target
issues in ``c+4``.

BTIC hits and misses
--------------------

The BTIC is modelled as a table that changes in program order only. Each of
its BTIC_ENTRIES entries has a valid bit, a lock bit and a tag (a halfword
target address). A round-robin pointer starts at entry 0.

When a predicted-taken transfer commits, its target is looked up:

* a valid entry with that tag is a hit;
* otherwise it is a miss, and the entry for the target is chosen: a locked
  entry whose tag is the target if there is one, else the first unlocked
  entry at or after the round-robin pointer (counting cyclically), after which
  the pointer moves to the entry following it. The chosen entry becomes valid
  with that tag. When every entry is locked and none has the tag, nothing
  changes and every transfer to that target misses.

A miss counts only once the first instruction at the target has issued. If
the stream the transfer started ends before that, the miss leaves the table
as it was: no entry is chosen and the pointer does not move, so the next
transfer to the target misses again. Such a stream ends with a redirect that
does not flush the transfer, for example an interrupt taken in the
transfer's WB cycle or after it, or a debug halt (the end of a single step
among them), or with a flush by a slave-port write into ITCM. The target must have issued in a cycle before the one in which the
redirect is taken (the WB cycle of the interrupt) or the flush happens. For
example, a ``jal`` that misses, issues in cycle ``c`` and commits in ``c+3``
leaves no entry when an interrupt is taken in ``c+3``, because its target
can issue in ``c+3`` at the earliest.

A transfer that the hardware found in the BTIC but that commits after the
flush of a slave-port write into ITCM (paired behind a peripheral access
whose wait the write fell in) counts as a miss and leaves the table as it was.

A predicted-taken branch that resolves not taken (a mispredict) neither hits
nor misses and leaves the table alone. ``mbtictag`` writes set the selected
entry's tag and lock bit and clear its valid bit. A flush clears every valid
bit and keeps tags and lock bits. ``fence.i``, every store into ITCM and every
slave-port write into ITCM flush the table.

The hardware looks entries up when the lookahead decoder predicts a transfer,
long before it commits, and keeps pending fills so that its answers are the
same as this table's. A fill writes its entry only after the target has
issued, and by then it holds all 16 bytes or the stream's next transfer, so
every hit costs exactly the K = 0 of the release rule.

WB redirects
------------

``ecall``, ``ebreak``, every exception, ``mret``, ``fence.i`` and every store
into ITCM redirect from WB. So does a CSR instruction that writes (``csrrw`` and ``csrrwi`` always,
the set and clear forms when their operand field is not zero) any of these
CSRs: ``mstatus``, ``mstatush``, ``mie``, ``pmpcfg0`` to ``pmpcfg3``,
``pmpaddr0`` to ``pmpaddr15``, and every custom CSR in the ranges
``0x7C0`` to ``0x7FF`` and ``0xBC0`` to ``0xBFF``. The new stream starts at the
trap vector, at ``mepc`` for ``mret``, and at the next instruction otherwise.
An ``mret`` that reads a frame starts its stream at the frame's ``mepc``
instead, and its first instruction issues in the cycle that section
*Stacked mret* gives.

Peripheral accesses
-------------------

A load or store to peripheral space makes no TCM access and takes the same
path through EX and MEM as any other. In the first cycle ``w`` in which it is
in WB, a slot cycle included, it is presented on the master port (``arvalid``,
or ``awvalid`` with ``wvalid``), unless an older instruction of its pair
traps. The response is taken in cycle ``r`` (``rvalid`` with ``rready``, or
``bvalid`` with ``bready``) and registered, so the access commits in ``r+1``.
The hart is frozen from ``w`` to ``r``, these cycles are frozen cycles for the
release rule, and the other instruction of its pair in WB commits in ``r+1``
with it (a younger one only when the access does not fault). With a bus that
accepts the address at once and answers ``N`` cycles later, a peripheral
access therefore costs ``N+1`` cycles more than a TCM access. An interrupt
whose take would fall in ``w`` to ``r`` is taken in ``r+1``, after the access
commits, so its handler issues in ``r+8``. It is taken only when the
controller still requests it in ``r+1``, so a level source that drops during
the wait is not taken. A misaligned peripheral access traps without a bus
access.

Slave writes into ITCM
----------------------

The slave port writes ITCM only in a slot cycle ``s``, in both arbiter modes.
In strict mode the slot counter opens the slot for a waiting write at its
next count of 15. A beat with only some strobes set reads its word in one slot
and writes it in the next slot. Its read slot is opened in strict
mode too and freezes the hart like any other slot, but flushes nothing. The
BTIC is flushed in ``s`` and the hart refetches from the pc after its last
commit. The instructions in EX, MEM and WB in ``s`` are dropped in the first
unfrozen cycle after ``s`` without committing, and a divide in flight is
abandoned and issued again later. In that cycle a load or store in EX makes no
TCM access and a store in MEM does not write, as at any WB redirect, and every
freeze due after ``s`` is cancelled. The refetch is a WB redirect anchored at
``s`` with K = 3, so when no other cycle is frozen the next instruction issues
in ``s+4``.

An interrupt taken in the first unfrozen cycle after ``s`` wins over the
refetch, as when the slot is cycle 1 of an entry and the take comes in cycle
2. The instructions in WB then commit as at any take, a waiting ``wfi``
included, those in EX and MEM are dropped, ``mepc`` is the pc after the
commits, and the handler issues seven cycles after the take. The write and
the flush stay as made. A debug halt due in that cycle keeps the interrupt
back, so the refetch goes ahead and the halt is taken in the cycle after it.
A resume due in that cycle is also taken in the cycle after it (*Debug*,
section *Resume*).

An ``mret`` in WB in the first unfrozen cycle after ``s`` is dropped with the
rest and does not chain, even when the controller offers a chain, because a
chain is the commit of the ``mret`` itself and the refetch allows no commit
there. The ``mret`` blocks a take in that cycle as it does anywhere. It issues
again after the refetch, and it chains then if a source still qualifies. A
legal write to a controller CSR in WB in that cycle is dropped the same way
and blocks a take there too. A chain due in ``s`` itself holds the slot, as a
take does (section *Interrupts*).

A peripheral access in WB is the one exception, because it may already be on
the bus. When the instruction in WB in cycle ``s`` is a peripheral access that
goes out (neither it nor the older instruction of its pair traps), anywhere
from its first WB cycle until it commits, it is not dropped. It commits in the
first unfrozen cycle after its response, ``r+1`` as above or later when slots
fall there, together with its partner. The refetch then leaves from that cycle
as a WB redirect with K = 3 to the pc after the last commit of the cycle,
which is the instruction after the pair when both commit. A trap in that
cycle, such as the access fault of an error response, or an interrupt taken
in it replaces the refetch. An interrupt entry keeps the timing of
*Interrupts* and ``mepc`` is the pc after the commits, while the write and the
flush stay as made. A debug halt due in that cycle is taken there too and
replaces the refetch, with ``dpc`` the pc after the commits.

When a slave write lands relative to its AXI handshakes is given in
*AXI4 slave port*, section *ITCM writes*.

Interrupts
----------

An interrupt source's input is synchronized by two flops. Cycle 0 of an entry
is the cycle that begins with the second rising clock edge at which the input
is sampled asserted. The controller's request is registered and valid in
cycle 2, and the interrupt is taken at WB in cycle 2 when it is enabled
(``mie.MEIE`` set, and ``mstatus.MIE`` set or the hart in U-mode). The
instructions in WB in cycle 2 commit, unless one carries an exception, in
which case the interrupt wins and that instruction does not commit. Everything
younger is flushed and a running divide is abandoned. ``mepc`` is the pc of
the next instruction in program order that did not commit.

Cycles 3 to 5 read the handler's address from the vector table in ITCM
through IF1 to IF3, cycles 6 to 8 fetch the handler, and its first
instruction issues in cycle 9 and is in EX in cycle 10. Counted from the take
cycle ``w``, the handler issues in ``w+7``, with no frozen cycles in between.
A slot that falls in cycles ``w`` to ``w+7`` of an entry or a chain is held
and happens in cycle ``w+8`` instead, and the slot counter counts on
undisturbed. Section *Owed slots* gives the rule for the longer windows of
register stacking. Slots in cycles 0 and 1 of an entry freeze the hart as usual,
and the take still happens in cycle 2.

``wfi`` issues alone and no younger instruction issues while it is in EX,
MEM or WB. It waits in WB until the controller signals a source that is
pending and enabled in ``mirqen``, whatever its priority. That signal has the
latency of the request, so it is seen in cycle 2, and ``wfi`` commits then. If the interrupt can be taken, it is taken in that
cycle as above. Otherwise ``wfi`` is a WB redirect to the next instruction.
The take holds a slot in its own cycle as any take does, also when that slot
belongs to a waiting slave write into ITCM. The ``wfi`` then commits in ``w``
and the write moves to ``w+8``, where it drops the handler's first
instruction (issued in ``w+7``). The handler then issues again in ``w+12``
when no other cycle is frozen.
An ``mret`` that finds a source above both the level
it returns to and the threshold, while it would return with interrupts
enabled, chains straight into that handler: the ``mret`` commits in WB cycle
``w``, ``mepc`` and the saved level stay, and the new handler issues in
``w+7``. The source chosen is the one the controller requests in cycle ``w``.
An ``mret`` run by a single step never chains, because interrupts stay
disabled from the step's resume until the hart halts again.

Register stacking
-----------------

With stacking enabled, an interrupt entry writes a frame to DTCM beside
the vector read, and an ``mret`` that finds FRAME set holds WB while it reads
the frame back. While ``mstack.EN`` is clear and no ``mret`` finds FRAME
set, nothing on this page changes. The frame, the ``mstack`` bits and the
outcome of every fault are specified in *Interface specification*, section
*Register stacking*. Cycles count from the take cycle ``w`` of a stacked
entry and from the first WB cycle ``m`` of an ``mret`` with FRAME set, and,
as everywhere on this page, they count only cycles in which the hart moves.

Stacked entry
~~~~~~~~~~~~~

A take with EN set is the take of *Interrupts*. The handler still issues
in ``w+7`` and is in EX in ``w+8``, and the entry stays at 10 cycles. The
frame is written beside the vector read, one doubleword a cycle, from the
registers as the commits of ``w`` left them.

=========  =================================================================
cycle      what happens
=========  =================================================================
w          take at WB
w+1        the base is checked
w+1+k      DW k is written (k = 0 to 9), each with its own PMP check
w+7        the handler's first instruction issues, but no load or store
w+8        the handler's first instruction is in EX, still no load or store
w+9        loads and stores issue again
w+10       the frame check cycle, in which DW9 is written and the hart is
           frozen
w+11       the earliest cycle for the handler's first commit, its first
           DTCM request and a fault of the frame
=========  =================================================================

The frame check cycle ``w+10`` belongs to every stacked take. It freezes
the hart like a slot cycle: nothing issues, moves or commits, ``mcycle`` and
the event counters count, and the release rule does not count it as an
unfrozen cycle. The handler's first instruction therefore reaches WB in
``w+10`` and commits in ``w+11`` at the earliest, when every check of the
frame is known from flops.

No load or store issues in ``w+7`` or ``w+8``, whatever its address, because
ID cannot tell DTCM from the other regions (the address is formed in EX).
One that issues in ``w+9`` is in EX in ``w+10``, which is frozen, and in
``w+11``, so its DTCM request is made in ``w+11`` at the earliest. A
peripheral access that issues in ``w+9`` reaches the bus in ``w+13``.

For example, the two-instruction handler of the interface page starts with
a ``jal`` to the C function, which issues in ``w+7``. On a BTIC hit the
function's first instruction issues in ``w+8``. On a miss it needs two
unfrozen cycles after ``w+7``, which are ``w+8`` and ``w+9``, and because
``w+10`` is frozen it issues in ``w+11``. Were that instruction a store, a hit
would have it wait until ``w+9``.

A bad base or a refused frame write is taken as a store access fault at WB
in the first cycle in which the hart moves after ``w+10``, normally
``w+11``. It replaces the commit of whatever is in WB, so no instruction of
the handler commits, and it wins over a slave write's refetch and a debug
halt due in that cycle. The fault is a WB redirect (K = 3), so the ``mtvec``
handler issues four moving cycles later, normally in ``w+15``.

A bad vector table entry during a stacked entry is found in ``w+3`` and
taken there, as without stacking, and the exception handler issues in
``w+7``. DW0 to DW2 are written in ``w+1`` to ``w+3`` and nothing after. The
frame check cycle ``w+10`` and the wait of loads and stores apply all the
same, because they are fixed for every stacked take. No frame fault follows
when the base was good and DW0 to DW2 were allowed. When the base was bad or
one of them was refused, the frame fault is still taken after ``w+10`` as
above, flushing the exception handler's first instructions.

Stacked mret
~~~~~~~~~~~~

An ``mret`` with FRAME set that does not chain in ``m`` flushes everything
younger in ``m`` (a store in MEM does not write) and reads the frame from
``x2`` as it stands in ``m``, base first:

==========  ================================================================
cycle       what happens
==========  ================================================================
m           the ``mret`` is in WB and the base is checked
m+k         DW k is requested (k = 0 to 9), with its PMP check
m+1+k       DW k's data returns, is corrected and registered
m+2         DW0 is in, the redirect to the frame's ``mepc`` is registered
m+3         IF1 of the return stream
m+2+k       the registers of DW k are written (DW1 to DW8, two a cycle)
m+11        DW9 is applied and the ``mret`` commits
m+12        the first returning instruction issues
==========  ================================================================

The ``mret`` holds WB from ``m`` to ``m+11``, and nothing else can freeze the
hart in those cycles. Its cost is 12 cycles from ``m`` to the first
returning instruction's issue, where a plain ``mret`` takes 4. Owed slots
are taken from ``m+12`` on and delay that issue by one cycle each. The
return stream's fetch uses the frame's MPP from ``m+2`` until the ``mret``
commits or chains. An ``mret`` with FRAME clear costs what a plain ``mret``
costs.

A read fault replaces the commit. A bad base makes no read and faults in
``m+2``. A refused read of DW k (refused at its request in ``m+k``) and an
uncorrectable error in DW k (data in ``m+1+k``) fault in ``m+2+k``. After a
refusal nothing more is read. After an uncorrectable error the read of
DW k+1, already requested in ``m+1+k``, is still made and reports its
corrected errors, and nothing later is read. An uncorrectable error pulses
``ecc_uncorrectable_o`` in ``m+3+k``. The fault is a WB redirect (K = 3), so
the ``mtvec`` handler issues four moving cycles after it. A corrected error
costs no cycle.

Chains with a frame
~~~~~~~~~~~~~~~~~~~

An ``mret`` with FRAME set that chains in ``m`` reads and writes nothing,
and the chained handler issues in ``m+7`` as after any chain. The chain
condition is checked again in every WB cycle ``c`` from ``m`` to ``m+11``,
on the CSRs, which do not change during the reads. When it holds, the
``mret`` chains in ``c``: the reads end, no register is written in ``c``,
and the handler issues in ``c+7``. A source whose cycle 0 falls in ``m`` to
``m+9`` is requested by ``m+11`` at the latest and still enters in 10
cycles. A chain in ``c`` wins over a read fault due in ``c``.

While EN is set, an ``mret`` with FRAME clear never chains. It returns in
the cost of a plain ``mret``, and a waiting source is taken as a stacked
entry once the controller requests it again.

Owed slots
~~~~~~~~~~

A slot that falls inside a hold window is held off and owed. This applies
to the slot counter's 15 in slot mode and to a waiting slave write into ITCM
in strict mode. The windows are:

===========================  ==================================================
window                       cycles
===========================  ==================================================
entry or tail chain          ``w`` to ``w+7``, counted from the take or the
                             chain cycle
stacked entry                ``w`` to ``w+10``
stacked ``mret``             ``m`` to its commit (``m+11``), its fault or its
                             chain cycle, and a chain then opens its own window
===========================  ==================================================

A window's first cycle is held like the take cycle of an entry. A slot due
in the first cycle in which a stacked ``mret`` is in WB is therefore owed,
and that cycle is ``m``.

The slot counter keeps a count of owed slots, 0 to 2, which it takes one a
cycle in consecutive cycles from the first cycle that no window holds. An
owed slot is a slot cycle in every other respect. A slot that falls due
while owed slots are being taken adds one to the count, and no slot is
merged or lost. ``mslotcnt`` reads the free-running counter, which the owed
slots do not disturb.

The largest count is 2. A window is followed by a free cycle, except in
two cases. A stacked ``mret``'s reads can end in a chain, which opens the
chain's window in the same cycle, and a stacked handler whose first
instruction is its ``mret`` has that ``mret`` in WB in ``w+11``, right after
the entry's window. Both together give the longest run of windows, from
``w`` to ``w+29`` (30 cycles), which holds at most two slots, 16 cycles
apart. Everywhere else a free cycle follows, because a chained handler
reaches WB three cycles after it issues and a preemption needs a handler
instruction to commit first. For example, the windows of a stacked ``mret``
that chains in ``m+11`` run from ``m`` to ``m+18``. With slots due in
``m+1`` and ``m+17``, both are owed and taken in ``m+19`` and ``m+20``, so
the chained handler's first instruction, issued in ``m+18``, reaches EX in
``m+21``.

While EN is clear and no ``mret`` finds FRAME set, only the first window
exists, at most one slot is owed, and it is taken in ``w+8`` as section
*Interrupts* gives.

Debug over stacking
~~~~~~~~~~~~~~~~~~~

A halt request is held back from ``w`` to ``w+10`` of a stacked entry and
taken in the first cycle after, which is ``w+12`` when a frame fault is taken
in ``w+11``. A stacked ``mret`` holds a halt back until it commits, faults or
chains, as any ``mret`` in WB does. A single step over a stacked ``mret``
reads the frame, commits in ``m+11`` and halts in ``m+12``, and a step never
chains.

Float instructions
------------------

A float instruction goes through EX, MEM and WB like a multiply. One that
issues in cycle ``c`` commits in ``c+3``, counting only cycles in which the
hart moves, and in that WB cycle it writes ``rd`` and ORs its flags into
``fflags``. ``fdiv.s`` and ``fsqrt.s`` commit in ``c+18`` and block issue
like a divide. A slot cycle or a peripheral access that holds the hart moves
the commit a cycle later for every cycle it holds, as it does for every other
instruction. A float instruction that is flushed writes nothing.

One rule is added for the rounding mode. A float instruction whose ``rm``
field is 111 (dynamic) does not issue while a CSR instruction that writes
``frm`` or ``fcsr`` is in EX, MEM or WB. After ``csrw frm, a0`` issued in
cycle ``c``, a dynamic-mode instruction issues in ``c+4`` at the earliest,
where it would otherwise go in ``c+1``. A static ``rm`` has no such wait.
The wait also holds an instruction that the new ``frm`` will make illegal,
since that is only known once the write is done. An encoding that is illegal
for another reason, an instruction that carries an instruction access fault
and one that a breakpoint comparator matches issue at once, alone, like any
other trapping instruction.

Flags need no wait in either direction. A CSR instruction issues alone, so a
read of ``fflags`` or ``fcsr`` in WB cycle ``w`` sees the flags of every older
float instruction, which committed before ``w``. A float instruction younger
than a write of ``fflags`` or ``fcsr`` commits after it and ORs its flags into
the written value.

An interrupt, a trap or a debug entry treats a pipelined float instruction
as it treats a multiply, and abandons a running ``fdiv.s`` or ``fsqrt.s`` as
it abandons a divide: ``mepc`` (or ``dpc``) holds its address, nothing is
written, and it runs again from the start after the return. The interrupt
entry stays at 10 cycles.

CSR instructions
----------------

A CSR instruction reads and writes its CSR in WB. The value it writes to
``rd`` is ready for an instruction that issues three cycles after it (use
latency 2). In WB cycle ``w``:

* ``mcycle`` reads as its value in cycle ``w``, which is ``w`` when software
  has neither written nor inhibited it. A write in cycle ``w`` makes the
  counter hold the written value in ``w+1`` and count on from there.
* ``minstret`` reads as the number of instructions retired before cycle
  ``w``. A write sets it.
* A write of one half of a 64-bit counter sets that half, and the other half
  counts on as if there were no write. An instruction that writes either half
  of ``minstret`` is not counted.
* ``mhpmcounter3`` to ``mhpmcounter6`` count their events in the cycles
  before ``w``, the same way.

Exceptions
----------

An exception is taken when its instruction is in WB. The older instruction of
a pair commits in the same cycle if it has no exception of its own. Everything
younger is flushed, and a store in MEM does not write.

================================  ==========  ======================================
exception                         ``mcause``  ``mtval``
================================  ==========  ======================================
instruction access fault          1           ``pc``, or ``pc+2`` when only the second halfword faults
illegal instruction               2           the instruction bits (16-bit forms zero-extended)
breakpoint (``ebreak``)           3           ``pc``
load address misaligned           4           the address
load access fault                 5           the address
store address misaligned          6           the address
store access fault                7           the address
environment call from U-mode      8           0
environment call from M-mode      11          0
================================  ==========  ======================================

Within one instruction the order is instruction access fault, illegal
instruction, breakpoint or environment call, misaligned address, access fault.

Example
-------

This loop runs from ITCM with ``a2`` holding 0x8010_0000::

    loop: lw   a0, 0(a2)      # c
          addi a2, a2, 4      # c      paired with the load
          add  a1, a1, a0     # c+2    load use latency 1
          addi a3, a3, -1     # c+2    paired
          bnez a3, loop       # c+3    backward, predicted taken, ends group
                              # lw issues in c+6 (BTIC miss, K = 2)

One iteration takes 6 cycles, and each ``mcycle`` read inside it agrees with
the reference model to the cycle.
