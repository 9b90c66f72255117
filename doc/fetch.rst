Fetch path
==========

``ams_fetch`` reads instruction packets from ITCM, corrects them, predicts
the direct transfers with the static rule, looks their targets up in the BTIC
and hands up to two aligned instructions a cycle to the back end. It runs
ahead of issue whenever it has room, but it never decides when an instruction
issues. The back end applies the release rule of *Timing*, and the fetch unit
only has to deliver the bytes in time for it.

Stages
------

A packet is one 64-bit ITCM word, four halfword slots. Packet ``p`` (byte
address bits 31:3) lives in the even bank when ``p[0]`` is 0 and in the odd
bank otherwise, at bank address ``p[12:1]``.

=======  ====================================================================
stage    work
=======  ====================================================================
IF1      picks the read address (back end redirect, then the registered
         lookahead redirect after its BTIC lookup, then the next packet),
         checks room and requests the ITCM. The first read of a stream takes
         the target packet and the next one, one from each bank. Later reads
         take one packet.
IF2      takes the raw words from the banks, computes their syndromes and
         has both words of each packet checked against the PMP
IF3      corrects single-bit errors, reports errors to the ITCM, predecodes
         the packet and registers the lookahead redirect
queue    ``FETCH_QUEUE_DEPTH + 1`` packets with their predecode bits and faults
aligner  offers the two oldest instructions from the two head packets
=======  ====================================================================

IF1, with the BTIC lookup and the room budget, is its own module
(``ams_fetch_if1``). IF2 and IF3 are written out in ``ams_fetch``, which also
holds the BTIC, the queue and the aligner.

With no lost ITCM cycle, a redirect that is valid in cycle ``t`` is read in
``t``, corrected in ``t+2`` and offered in ``t+3``.

A read that is not granted (a data access or the slave port took the ITCM)
is simply repeated in the next cycle. A redirect flushes IF2, IF3, the queue
and the aligner in the cycle it is valid, and the read of the new target goes
out in that same cycle. After reset the unit requests nothing until the
first redirect, which the back end sends to the boot address.

Room for reads
~~~~~~~~~~~~~~

The queue has ``FETCH_QUEUE_DEPTH + 1`` slots. IF1 reads only when the
packets already in the queue, in IF2 and in IF3, plus the ones it is about to
read and the ones a BTIC hit supplies in the same cycle, number at most one
more than that. The extra one is IF3 itself. When the queue cannot take what
IF3 holds, IF3 keeps it and waits, and the budget guarantees that IF2 is empty
in that cycle, so no read data is ever dropped. The two packets of a first
read enter the queue together or not at all. A read that completes a packet a
hit left half full needs no slot of its own and is not counted.

The slot beyond ``FETCH_QUEUE_DEPTH`` is there for the BTIC. In the cycle a
transfer issues, its packet and at most one older packet are still in the
queue, a hit adds up to three packets, and the read that goes on after the
hit must go out in that same cycle (see *BTIC*). With four slots that would
not fit a budget computed from flops.

We need the extra packet because the budget is computed from flops only. The
issue count from ID arrives late in the cycle, and it would not fit in front
of the ITCM request and the arbiter. The queue itself does use the issue
count, so it takes a packet in the same cycle it releases one. In steady
sequential flow the queue holds two packets at the start of every cycle, one
packet sits in IF3 and one in IF2, and IF1 reads the fifth.

Frozen cycles
~~~~~~~~~~~~~

While ``freeze_i`` is high no state changes and no request is made, with one
exception. A word granted in the cycle before a slot cycle shows on the read
data outputs during the slot cycle only, because the slave port may read the
bank in the slot. IF2 keeps that word in a holding register and uses it once
the freeze ends. ECC reports are not sent in a frozen cycle, and a redirect
that is valid during a freeze is acted on in the first cycle after it.

Predecode and the static rule
-----------------------------

IF3 looks at a window of nine halfwords: the last halfword of the previous
packet of the stream, kept when it begins a 32-bit instruction, followed by
the one or two packets in IF3. The first halfword of a stream is the target's
halfword, and the halfwords before it are not part of the stream. From there
the boundaries follow from the length bits (``[1:0]`` is ``2'b11`` for a
32-bit instruction). For every instruction that begins in the window and is
complete, the lookahead decoder applies the static rule and adds the
instruction's own offset to its pc.

============================================  ==============================
instruction                                   prediction
============================================  ==============================
``jal``, ``c.j``, ``c.jal``                   taken
``beq`` .. ``bgeu``, ``c.beqz``, ``c.bnez``   taken if the offset is negative
``jalr``, ``c.jr``, ``c.jalr``                not predicted (resolved in EX)
everything else                               not a transfer
============================================  ==============================

The first predicted-taken transfer in the window wins. Its redirect is
registered for IF1 in the next cycle, and the halfwords after it are dropped,
along with the packets in IF1 and IF2 of that cycle. A back end redirect in
the same cycle wins over it. A 32-bit transfer whose halves lie in two
packets is predicted when its second packet is in IF3, which is why the
previous packet's last halfword is kept. For example, a ``jal`` at byte 6 of
packet ``p`` is predicted when ``p+1`` is in IF3, and ``p+1`` then enters the
queue with only its first halfword.

The redirect of a packet that waits in IF3 goes out once, in its first IF3
cycle.

Queue
-----

The queue is a ring of flops. Each entry holds:

================  ============================================================
field             meaning
================  ============================================================
``addr``          packet address (byte address bits 31:3)
``data``          corrected 64 data bits
``hw_valid``      halfwords that belong to the stream and have not been taken
``hw_is32``       a 32-bit instruction begins at this halfword
``hw_taken``      last halfword of the predicted-taken transfer
``hw_fault``      instruction access fault, per halfword
``hw_fault_ecc``  the fault is an uncorrectable error
``btic_hit``      the transfer in this packet hit the BTIC
``hold``          a BTIC packet that waits for the rest of its halfwords
``odd``           the stream's target had bit 0 set, until ID takes slot 0
================  ============================================================

It takes up to three packets a cycle (two from IF3, three from a BTIC hit)
and releases up to two, and a packet may enter the slot released in the same
cycle. A packet whose ``hw_valid`` runs empty is released, unless ``hold`` is
set. Faults are kept per halfword because a hit and a later read can each
supply part of one packet. The bound checker asserts that the queue never
overflows or underflows.

Aligner
-------

The aligner starts at the lowest valid halfword of the head packet. Slot 0
is the instruction there, joined with the next packet's first halfword when
it is a 32-bit instruction at byte 6. Slot 1 is the instruction after it.
Slot 1 is valid only when slot 0 is valid and is not a predicted-taken
transfer, because the transfer ends its group and what follows it belongs to
another stream. The aligner also works out, for each issue count that ID can
report (zero, one or two), which halfwords of the head packets are taken and
which head packets run empty. The queue and IF3 build their next state for
each of the three, and ``id_issue_cnt_i`` only picks one in front of the
flops, because it arrives late in the cycle. We tried a form in which the
issue count picks only each entry's source and mask, which shortened the
path in the fetch unit synthesized alone by 62 ps, but the whole chip then
missed 2.5 ns by 503 ps through the issue logic into the queue entries, so
the queue keeps its three whole next states.

==================  ==========================================================
field               value
==================  ==========================================================
``pc``              address of the first halfword
``instr``           the instruction, a 16-bit form in ``[15:0]`` with
                    ``[31:16]`` zero
``compressed``      16-bit instruction
``pred_taken``      the static rule predicted it taken
``btic_hit``        the transfer's target hit the BTIC (K = 0 in the release
                    rule); while the lookup is still open it shows the lookup's
                    answer of this cycle
``fault``           the first or the second halfword lies in a faulted packet
``fault_upper``     only the second halfword's packet faulted (``mtval`` is
                    ``pc + 2``)
``fault_ecc``       the faulted packet had an uncorrectable error
==================  ==========================================================

What the release rule can rely on
---------------------------------

The fetch unit is never the reason the release cycle is missed. Without lost
ITCM cycles:

* after a back end redirect valid in cycle ``t``, the target instruction is
  offered in cycle ``t+3``, at every target offset, including a first 32-bit
  instruction at byte 6 that spans two packets;
* after ID takes a predicted-taken transfer in cycle ``c``, its target is
  offered by cycle ``c+3``, whatever the queue held before;
* from then on, while the stream runs sequentially, slot 0 and slot 1 are
  valid in every cycle even when ID takes two 32-bit instructions a cycle.

The second point holds because the halfwords after a transfer are dropped.
When ID takes the transfer, at most the two head packets are still in the
queue, so the budget lets IF1 read the target in that cycle at the latest.
Each ITCM cycle lost to a data access may delay these by one cycle, which is
covered because the back end stops issue for one cycle for each.

Faults and ECC
--------------

A packet outside ITCM is not read. It is marked with an instruction access
fault and flows through the stages with the same timing, its data zero. A
packet with an uncorrectable error is marked with ``fault`` and
``fault_ecc``. A faulted packet is cut into 16-bit pieces and never predicts,
so the stream runs on sequentially until the back end traps on the first
faulted instruction that commits. A 32-bit instruction whose second half
lies in a faulted packet carries ``fault_upper``.

A target with bit 0 set is treated like one outside ITCM from the stream's
first packet on, so the stream reads nothing and its first instruction faults
in the same cycle as it would outside ITCM. Only the boot address can be odd,
because every other redirect source clears bit 0. The first packet carries
``odd`` into the queue, and the aligner puts it into bit 0 of slot 0's ``pc``.
The trap then writes the boot address to ``mtval`` and the same address with
bit 0 clear to ``mepc``. For a boot address of 0x8000_0101 the first
instruction traps in cycle 6, as it does for 0x0000_0100.

The PMP check works per 32-bit word. Fetch shows the packet addresses of IF2
on ``pmp_if2_addr_o``, and ``ams_core`` answers on ``pmp_if2_deny_i`` in the
same cycle with one bit per word, from four copies of ``ams_pmp`` that use the
current privilege and the execute permission. The answer moves into IF3 with
the packet, and a refused word sets ``hw_fault`` on its two halfwords as the
packet enters the queue. Unlike the faults above, it changes neither the data
nor the predecode. Boundaries and predictions come from the bytes as read, so
a refused jump is still predicted, and the back end treats it as a transfer
until it traps. We keep the predecode free of the PMP because a BTIC fill
takes its halfwords from IF3, and a line fetched in U-mode must run in
M-mode later. For the same reason the fill never takes the PMP fault bits.

Every packet read from ITCM with a non-zero syndrome is reported on
``ecc_even_o`` or ``ecc_odd_o`` once, in its first IF3 cycle, with the word
address, the syndrome and the corrected data. Packets fetched on the wrong
path are reported too, including reads that a redirect dropped in IF1 or IF2.

Interrupt vector read
---------------------

A back end redirect with ``redirect_vector_i`` set names an entry of the
interrupt vector table rather than an instruction. IF1 reads only the packet
that holds the entry, from one bank, and marks the read so that it is checked
and reported like any other but never enters the queue. IF1 then reads
nothing until IF3 has the word. There the 32-bit entry is taken from the
corrected packet (``target[2]`` picks the half), bit 0 is cleared, and the
address is registered for IF1 as a first read of both banks, with no BTIC
lookup. With the redirect valid in cycle ``t``, IF1 reads the entry in ``t``
and the handler in ``t+3``, and the handler is offered in ``t+6``.

When the entry lies outside ITCM or has an uncorrectable error, IF3 sends IF1
to ``trap_vector_i`` (``mtvec``) instead, at the same time. In both cases IF3
reports the outcome to the back end in its cycle on ``vector_done_o``,
``vector_fault_o``, ``vector_ecc_o`` and ``vector_target_o``.

BTIC
----

The branch target instruction cache (``ams_btic``) has ``BTIC_ENTRIES``
entries (16, 4 for the proofs), fully associative on the halfword target
address. An entry holds its tag, a valid and a lock bit, and the stream from
the target on: up to eight halfwords with their predecode bits, the fault
flags of the packets they came from, and the first predicted-taken transfer
among them with its target already computed. Entries are flops, because a
hit must be read in the cycle of the lookup.

Lookup and hit
~~~~~~~~~~~~~~

A lookahead redirect from IF3 does not read its target at once. IF1 first
looks the target up, and it waits while IF3 still holds a live packet, so
that the transfer is always the last packet in the queue while its lookup is
open. A hit goes into the queue in that cycle as up to three packets (the
target's packet from the target halfword on, the next one, and the first
halfwords of the third), and IF1 reads on in the same cycle from the first
halfword the hit did not supply, with a stream's first read of two packets.
That read marks its first packet to complete the third packet of the hit,
which waits in the queue with ``hold`` set until the merge. When the last
supplied halfword begins a 32-bit instruction, IF1 passes it on as the lead
halfword, so that IF3 finds the boundary and predicts a transfer that spans
the two.

For example, a hit at 0x8000_1006 supplies 0x8000_1006 to 0x8000_1015, as
the packets at 0x1000 (one halfword), 0x1008 (four) and 0x1010 (three, held),
and IF1 reads the packets at 0x1010 and 0x1018 starting at halfword 3.

When the entry holds a predicted-taken transfer, the hit supplies the bytes up
to it and registers the transfer's target as a new lookup for the next cycle,
with no read in between. A loop of two packets, or a ``jal`` at a target,
therefore runs at no cost per iteration.

The lookup result is set in the transfer's queue packet when the hit is
supplied or the miss opens its fill. Until then the queue shows the result of
the lookup in the cycle itself, so a transfer that issues while its lookup
waits for room still carries the right ``btic_hit`` bit.

What the release rule can rely on for hits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every entry and fill that a hit can reach holds 16 bytes or ends at its own
transfer (see *Misses and pending fills*). A hit offers the target in the
cycle after the transfer issues (K = 0) and never leaves the aligner short
of bytes after it. The hit supplies all it has in one cycle, so issue uses at most 16 of its
bytes before the read that goes on after it arrives three cycles later. In
the cycle the transfer issues, the queue holds at most two packets and the
three of the hit fit, and the budget lets the read go out in that cycle.

Misses and pending fills
~~~~~~~~~~~~~~~~~~~~~~~~

A miss opens one of four pending fills and IF1 reads the target as before
(K = 2). The fill picks its victim at once: a locked entry whose tag is the
target, else the first unlocked entry from the round-robin pointer on, which
then moves past it. When every entry is locked and none has the tag, the fill
has no victim, and the transfer misses again next time. From the miss on, the
victim no longer hits and the fill does, unless a younger fill took the same
victim.

The fill collects the halfwords of its stream (reads of that stream carry a
``collect`` bit) until it holds eight or the stream's transfer. It takes them
in a packet's first IF3 cycle, whether or not the queue has room for the
packet then, and writes them into the fill a cycle later. Taking them when the
queue takes the packet would put the fill behind the late issue count. A hit
on the youngest fill sees the halfwords that arrive in the same cycle. A
redirect closes the fill in the cycle it reaches fetch, one cycle after the
back end discards, so the packet IF3 held in the discard cycle still reaches
the fill.

A fill goes through three steps before it writes its entry. It is committed
when its transfer commits, released when the transfer's target has issued,
and closed when it holds its bytes or a redirect ends the stream. Fetch sees
the release itself. When the last instruction of an issue group is a
predicted-taken transfer that missed, the next issue is its target, and the
BTIC hears of it a cycle later because the issue count comes late in the
cycle. A discard or a flush in that later cycle still finds the fill
released, also when the cycle is a frozen slot in which only the flush acts,
so a target that issued before the cycle of a redirect or flush always counts,
as *Timing* requires.
The oldest fill writes its entry once it is released and closed. It does not
when an ``mbtictag`` write to its victim came in between, because that write
is younger. A miss that finds all four fills in use waits in IF1 until the
oldest one has written its entry.

We wait for the release because from then on a fill is known to be
complete. The first read of the target goes out in the first cycle from the
transfer's issue on that does not lose the ITCM, and the read of the third
packet, when the target's offset needs one, in the next such cycle. Every
cycle that loses the ITCM freezes the cycle after it, so that packet is in
IF3 by the first cycle in which the release rule lets the target issue
(after two unfrozen cycles), and a released fill holds 16 bytes or its
transfer. A fill that a redirect or a flush catches before its release is
dropped, whether or not its bytes happened to arrive early, so the model can
tell from the program alone (see the BTIC section of *Timing*). The common
case is an interrupt taken in the transfer's WB cycle, which the target can
never beat.

The back end sends three notices (``btic_notice_t``):

===========  =================================================================
notice       meaning
===========  =================================================================
``commit``   a predicted-taken transfer that missed commits in WB, so the
             oldest fill that has not committed has
``discard``  a back end redirect: every fill that is not released is
             dropped, and the round-robin pointer goes back to where the
             oldest of them found it
``flush``    ``fence.i`` or a store into ITCM commits
===========  =================================================================

A dropped fill leaves its victim as it was, still valid with its old tag if
it was valid, and the pointer goes back, so the next lookup of the target
misses at the ordinary cost. A predicted-taken branch that resolves not taken
drops its own fill and every younger one. A transfer that missed is in WB
before its target can issue (K = 2), so every instruction that can redirect
from EX or WB is either older than it (and the transfer is flushed) or comes
after its target, when the fill is released.

Flushes
~~~~~~~

``fence.i`` and a store into ITCM flush at commit, and so does a slave write
into ITCM (``slave_flush_i``), in its own cycle even when that cycle is
frozen. A flush clears every valid bit and every fill, and locked entries keep
their tag and lock. A released fill still writes its tag, and one that is not
released is dropped as at a redirect. Every flush comes with a refetch by the
back end, so every later lookup in program order sees the cleared BTIC, and a
hit never supplies bytes fetched before the flush.

CSRs
~~~~

``mbticsel`` (0x7C0) and ``mbtictag`` (0x7C1) live in the CSR file, which
passes the selected index and the write to fetch. Both are refetching writes.

=============  ===============================================================
CSR            layout
=============  ===============================================================
``mbticsel``   bits 3:0 (1:0 for four entries) select the entry; other bits
               read 0
``mbtictag``   write: bits 31:1 the tag, bit 0 the lock; the entry's valid bit
               is cleared. Read: bits 31:2 of the tag, bit 1 valid, bit 0 lock
=============  ===============================================================

Tag bit 1 does not read back, so software that needs it keeps its own copy. A
read shows the committed entry.

Execute check of hits
~~~~~~~~~~~~~~~~~~~~~

The PMP checks fetch in IF2, which a hit bypasses. Fetch therefore shows the
packet addresses of the last hit on ``btic_check_addr_o`` and
``btic_check_valid_o`` in the cycle after the lookup, and takes the answer in
that same cycle. Six copies of ``ams_pmp`` in ``ams_core`` check both words of
each packet with the settings and the privilege of that cycle and answer on
``btic_check_word_fault_i``, one bit per word. A refused word sets the fault
on its two halfwords of that queue packet, both in what the aligner offers in
that cycle and in the packet from then on. A line cached in M-mode therefore
faults when U-mode hits it, and a line filled in U-mode runs when M-mode hits
it.

``btic_check_fault_i`` faults every halfword of a supplied packet at once.
The unit testbench drives it, and ``ams_core`` ties it to 0.

Verification
------------

``make test-fetch`` runs the unit testbench in ``dv/unit/fetch`` on six seeds
at the full queue depth and two seeds at depth 2 with four BTIC entries. A
behavioral ITCM holds a random program of 16- and 32-bit instructions and
transfers, encoded with the testbench's own SECDED code, with single and
double errors planted in about 4% of the words. The testbench drops grants at
random, raises slot cycles, sends redirects (in some phases every cycle), and
models the back end taking 0 to 2 instructions a cycle or as many as it may,
always under the release rule with the freeze that follows every lost read. An order
checker walks the image from every redirect target with the static rule and
compares every offered slot. It also checks every ECC report to the cycle,
the target offered at ``t+3`` and ``c+3`` at every offset, and, in the phases
without lost reads, that the aligner never runs short of bytes from the
release cycle on.

For the BTIC the testbench keeps its own program-order table, as *Timing*
states it. Every predicted-taken transfer that the back end model takes
commits three unfrozen cycles later, and the table's hit or miss for it must
equal the ``btic_hit`` bit the transfer was offered with. A hit's target must
be offered in the next cycle and the aligner must not run short after it. The
table applies a miss when the transfer commits and undoes it when a redirect
or a slave write comes before the target was taken. The back end model
discards fills at every redirect, flushes with a change of the
code at the start of a recurring target (so that a stale line would show as a
wrong instruction), writes ``mbtictag`` with and without the lock, reads
``mbtictag`` against the table, and raises slave writes in slot cycles. Half
of the redirects go to eight recurring targets, so that transfers come back
and hit, and one of them starts a chain of jumps that, with the back end
stalled, opens every fill. In one phase the execute check faults every
packet a hit supplies, and the target of every hit must then come with an
instruction access fault. The run fails if any cover point was not hit, one
of them a miss undone in this way. The same testbench builds under Verilator.

``ams_fetch_checker`` asserts the queue, budget and lookup rules, among them
that a lookup only runs with IF3 empty and that a miss with every fill in use
makes no request. ``ams_btic_checker`` asserts that a hit always comes from
the epoch of the last flush, that fills commit and are released in order,
that every hit and every entry written holds 16 bytes or a transfer, that a
redirect leaves only released fills, and that a flush leaves no valid entry
and no fill. The BTIC proof covers freshness and the fills a redirect leaves.
