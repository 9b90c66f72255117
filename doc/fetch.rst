Fetch path
==========

``ams_fetch`` reads instruction packets from ITCM, corrects them, predicts
the direct transfers with the static rule and hands up to two aligned
instructions a cycle to the back end. It runs ahead of issue whenever it has
room, but it never decides when an instruction issues. The back end applies
the release rule of *Timing*, and the fetch unit only has to deliver the
bytes in time for it.

Stages
------

A packet is one 64-bit ITCM word, four halfword slots. Packet ``p`` (byte
address bits 31:3) lives in the even bank when ``p[0]`` is 0 and in the odd
bank otherwise, at bank address ``p[12:1]``.

=======  ====================================================================
stage    work
=======  ====================================================================
IF1      picks the read address (back end redirect, then the registered
         lookahead redirect, then the next packet), checks room and requests
         the ITCM. The first read of a stream takes the target packet and the
         next one, one from each bank. Later reads take one packet.
IF2      takes the raw words from the banks and computes their syndromes
IF3      corrects single-bit errors, reports errors to the ITCM, predecodes
         the packet and registers the lookahead redirect
queue    ``FETCH_QUEUE_DEPTH`` packets with their predecode bits and faults
aligner  offers the two oldest instructions from the two head packets
=======  ====================================================================

With no lost ITCM cycle, a redirect that is valid in cycle ``t`` is read in
``t``, corrected in ``t+2`` and offered in ``t+3``.

A read that is not granted (a data access or the slave port took the ITCM)
is simply repeated in the next cycle. A redirect flushes IF2, IF3, the queue
and the aligner in the cycle it is valid, and the read of the new target goes
out in that same cycle. After reset the unit requests nothing until the
first redirect, which the back end sends to the boot address.

Room for reads
~~~~~~~~~~~~~~

IF1 reads only when the packets already in the queue, in IF2 and in IF3, plus
the ones it is about to read, number at most ``FETCH_QUEUE_DEPTH + 1``. The
extra one is IF3 itself. When the queue cannot take what IF3 holds, IF3 keeps
it and waits, and the budget guarantees that IF2 is empty in that cycle, so
no read data is ever dropped. The two packets of a first read enter the queue
together or not at all.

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

=============  ===============================================================
field          meaning
=============  ===============================================================
``addr``       packet address (byte address bits 31:3)
``data``       corrected 64 data bits
``hw_valid``   halfwords that belong to the stream and have not been taken
``hw_is32``    a 32-bit instruction begins at this halfword
``hw_taken``   last halfword of the predicted-taken transfer
``fault``      instruction access fault for the whole packet
``fault_ecc``  the fault is an uncorrectable error
=============  ===============================================================

It takes up to two packets a cycle and releases up to two, and a packet may
enter the slot released in the same cycle. A packet whose ``hw_valid`` runs
empty is released. The bound checker asserts that the queue never overflows
or underflows.

Aligner
-------

The aligner starts at the lowest valid halfword of the head packet. Slot 0
is the instruction there, joined with the next packet's first halfword when
it is a 32-bit instruction at byte 6. Slot 1 is the instruction after it.
Slot 1 is valid only when slot 0 is valid and is not a predicted-taken
transfer, because the transfer ends its group and what follows it belongs to
another stream. When ID reports ``id_issue_cnt_i``, the aligner clears the
halfwords taken in the head packets.

==================  ==========================================================
field               value
==================  ==========================================================
``pc``              address of the first halfword
``instr``           the instruction, a 16-bit form in ``[15:0]`` with
                    ``[31:16]`` zero
``compressed``      16-bit instruction
``pred_taken``      the static rule predicted it taken
``btic_hit``        0 until the BTIC is built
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

Every packet read from ITCM with a non-zero syndrome is reported on
``ecc_even_o`` or ``ecc_odd_o`` once, in its first IF3 cycle, with the word
address, the syndrome and the corrected data. Packets fetched on the wrong
path are reported too, including reads that a redirect dropped in IF1 or IF2.

BTIC attachment
---------------

The BTIC is not built. Its lookup point is IF1: a stream started by a
lookahead redirect raises ``btic_lookup_valid`` with its target until its
first read goes out, and ``btic_hit`` is tied low, so IF1 always reads the
target itself. A hit will supply its 16 bytes through the queue input, which
already takes two packets a cycle.

Verification
------------

``make test-fetch`` runs the unit testbench in ``dv/unit/fetch`` on six seeds
at the full queue depth and two seeds at depth 2. A behavioral ITCM holds a
random program of 16- and 32-bit instructions and transfers, encoded with the
testbench's own SECDED code, with single and double errors planted in about
4% of the words. The testbench drops grants at random, raises slot cycles,
sends redirects (in some phases every cycle), and models the back end taking
0 to 2 instructions a cycle, or as many as it may under the release rule
with the freeze that follows every lost read. An order checker walks the
image from every redirect target with the static rule and compares every
offered slot. It also checks every ECC report to the cycle, the target
offered at ``t+3`` and ``c+3`` at every offset, and, in the phases without
lost reads, that the aligner never runs short of bytes from the release
cycle on. The run fails if any cover point of the test plan was not hit.
