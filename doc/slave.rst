AXI4 slave port
===============

``ams_axi_slave`` gives a DMA or boot master access to both TCMs through a
64-bit AXI4 slave with 32-bit addresses. It decodes every beat on its own,
reads and writes one 72-bit TCM word per beat, and corrects and encodes the
SECDED check bits itself, as every TCM requester does. It runs on ``rst_ni``
alone, so a master can load firmware while the hart is held in reset.

The port has a read channel (``ams_axi_slave_read``), a write channel
(``ams_axi_slave_write``) and a small beat scheduler between them and the
two TCM requester ports. Each channel keeps one burst open and asks for one
TCM word at a time.

Ports
-----

The AXI signals carry exactly the names of the ``s_axi_*`` ports of
``ams_top``. ``awlock``, ``arlock``, the cache and protection fields and
``wlast`` are not used by the logic.

==========================  =====  ===========================================
port                        dir    meaning
==========================  =====  ===========================================
``tcm_ready_i``             in     both TCM initializers have finished
``itcm_req_o``              out    ITCM request (``tcm_req_t``)
``itcm_gnt_i``              in     the ITCM arbiter granted it this cycle
``itcm_even_rdata_i``       in     even bank read data, one cycle after grant
``itcm_odd_rdata_i``        in     odd bank read data
``itcm_snoop_i``            in     the ITCM write granted this cycle
``itcm_ecc_o``              out    corrected or uncorrectable ITCM error
``slot_i``                  in     this cycle is the slave port's slot
``itcm_write_pending_o``    out    an ITCM write waits for a slot
``itcm_write_done_o``       out    an ITCM write is granted this cycle
``dtcm_req_o``              out    DTCM request
``dtcm_gnt_i``              in     the DTCM arbiter granted it this cycle
``dtcm_rdata_i``            in     DTCM read data, one cycle after grant
``dtcm_snoop_i``            in     the DTCM write granted this cycle
``dtcm_ecc_o``              out    corrected or uncorrectable DTCM error
==========================  =====  ===========================================

Address decode
--------------

Every beat address is decoded by itself:

======================================  =====================================
beat address                            access
======================================  =====================================
0x8000_0000 to 0x8000_FFFF              ITCM word ``addr[15:3]``, bank ``addr[3]``
0x8010_0000 to 0x8010_7FFF              DTCM word ``addr[14:3]``
anything else                           none, the beat answers DECERR
======================================  =====================================

Bursts of type INCR, WRAP and FIXED are taken with 1 to 256 beats and sizes
of 1 to 8 bytes. The next beat address is computed within the 4 KiB page, as
AXI requires that no burst crosses one. A narrow read beat returns the whole
64-bit word, and the master picks its byte lanes. A narrow write beat writes
the lanes its strobes select. Some cases are outside the protocol and get a
defined meaning anyway: a size above 8 bytes runs as 8 bytes, and the
reserved burst type runs as INCR. ``burst_start`` also turns a WRAP burst of
a length other than 2, 4, 8 or 16 beats into INCR when it takes the address,
because the wrap mask is built from the low bits of ``len`` and would not be
a power of two. A WRAP burst with an unaligned address needs nothing
special. Its first beat uses the address as given and every later one steps
from the aligned address, so it touches the words of the burst from the
aligned-down address. For example, a 4-beat WRAP of 4-byte beats at
0x8010_000E has its beats at 0x8010_000E, 0x8010_0000, 0x8010_0004 and
0x8010_0008, the transfers of the same burst from 0x8010_000C.

Exclusive accesses (``awlock`` or ``arlock`` set) are served as normal
accesses and answered OKAY, never EXOKAY. The port has no exclusive monitor,
so a master that relies on exclusive access to the TCMs sees every exclusive
store succeed.

Read channel
------------

``arready`` is high when no read burst is open and ``tcm_ready_i`` is high.
An accepted burst asks for one word per beat. A beat in a TCM is requested
until it is granted, and a beat outside the TCMs goes on without a request.
Either way the beat spends one cycle in flight, in which the word returns
from the TCM, is corrected and is written into a three-entry response queue
with its ID, response and ``rlast``. A beat is requested only when the queue
has room for it and for the beat already in flight, so ``rready`` never
reaches the TCM request. With ``rready`` held high and every request granted,
one beat a cycle comes out, the first three cycles after the address
handshake. The burst
is closed once its last beat has been granted, and the next address can be
taken while the queue still drains.

Write channel
-------------

``awready`` is high when no write burst is open and ``tcm_ready_i`` is high.
A write burst stays open from its address handshake to its response
handshake. ``wready`` is high while a burst is open, the two-entry beat queue
has room and the burst has beats left to accept, so no data beat is taken
before its address. The beat count comes from ``awlen``, not from ``wlast``.

The head beat of the queue runs in one of three steps:

============  ================================================================
step          work
============  ================================================================
issue         A beat outside the TCMs or with no strobe set finishes at once
              and touches nothing. A beat with all eight strobes set requests
              one write of the encoded data and finishes when it is granted.
              A partial beat requests a read of its word.
read          The cycle after the read grant. The word is corrected, merged
              with the beat's bytes and kept in the held copy. A double error
              finishes the beat with SLVERR and nothing is written.
write         The merged word is encoded and requested as a write until it is
              granted, which finishes the beat.
============  ================================================================

Only the head beat runs, so beats are written one at a time in burst order.
Beats that share a word, as in a narrow INCR or a FIXED burst, each make
their own access, and a partial one reads the word as the beat before left
it.

A partial beat reads its word exactly once. While it holds the
word, every write to that word granted to another requester (seen on the
snoop input of the beat's TCM) is merged into the held copy with the beat's
own bytes on top, so the word it writes is always the newest data with its
own bytes in place. We register the snoop before comparing it, because
the grant behind it waits on fetch's request and the BTIC lookup, which
leaves no time for the merge in the same cycle. A write granted in cycle
``t`` is therefore merged in ``t+1``, into the held copy and into the write
itself if that goes out in ``t+1``. A write granted in the return cycle of
the read lands after the word was read and is merged the same way in the
first write cycle.
This is why a partial beat needs at most two slots however often the hart
writes the word. For example, a partial beat to 0x8010_0010 with strobes
0x0F reads DTCM word 2. If the hart stores to that word in the next two
cycles, both stores are merged into the held copy, and the slave writes the
hart's upper four bytes with its own lower four.

ITCM writes
-----------

Every ITCM access of the write channel, a direct write or either half of a
read-modify-write, is requested only in a cycle with ``slot_i`` high, in slot
mode and in strict mode alike. While such an access waits,
``itcm_write_pending_o`` is high, which lets the slot counter open a slot for
it in strict mode. The output is computed from flops only.
``itcm_write_done_o`` is high in the cycle a write is granted, so the hart can
flush the BTIC and refetch. ITCM reads of the read channel and all DTCM
accesses are requested whenever there is work, and the arbiters grant them
the cycles the hart leaves free or the slot.

The cycle of a full-strobe write follows from the handshakes alone. AW is
accepted only while no write burst is open, and W beats of a burst from the
cycle after its AW handshake, so AW and W offered together in cycle ``c``
give a W handshake in ``c+1``. A beat whose W handshake is in cycle ``d``
reaches the head of the beat queue in ``d+1``, or in the cycle after the beat
before it is done. From then on its ITCM write waits for the next slot, which
is the next cycle with the slot counter at 15 (or the cycle it is held to by
an interrupt entry, see *Timing*), and is granted there. For example, a
single-beat full-strobe write offered in cycle 100 with the counter reading 0
in cycle 96 is at the head in 102 and written in the slot of cycle 111.

A partial-strobe beat into ITCM reads its word in the first slot after it
reaches the head and writes it in the next slot, so its write always comes one
slot period after its read, whatever fetch does. The read slot freezes the
hart like any other slot but neither flushes the BTIC nor refetches. In strict
mode the counter opens a slot for the read as it does for a write, so the read
costs the hart one more frozen cycle. Taking the single-beat example above
with strobes 0x0F instead, the word is read in the slot of cycle 111 and
written in the slot of cycle 127.

Beat scheduler
--------------

Requests of the two channels go out together when they target different
TCMs. When both want the same TCM, they take turns: the channel that lost
the last granted contest goes first. The one exception is an ITCM access of
the write channel, which always goes first because it can use only a slot. A
request that loses, to the other channel or in the arbiter, is repeated in
the next cycle. An ITCM write that misses its slot waits for the next one.

Responses and their order
-------------------------

Each channel completes its own bursts in order. Order between the channels
is free, so a read and a write to the same word may be served either way.

=====================================  =============================================
beat                                   response
=====================================  =============================================
outside the TCMs                       DECERR, and a read beat returns zero data
read with an uncorrectable error       SLVERR, zero data
partial write whose read is            SLVERR, nothing written
uncorrectable
any other                              OKAY
=====================================  =============================================

A read beat carries its own response. A write burst gets one B response
after its last beat has been written or refused, with the worst response of
its beats, DECERR over SLVERR over OKAY.

Error reports
-------------

A corrected error in a word that either channel read costs no cycle. It is
reported on the TCM's ecc output one cycle after the word returned, that is
two cycles after the read grant, with the word address, the syndrome and the
corrected data. An uncorrectable error is reported the same way with
``uncorrectable`` set. Only one slave read per TCM returns in a cycle, so each
TCM gets at most one report a cycle. The one-cycle delay is within what the
scrubber allows, because it skips a report whose word was written in the
report cycle or the one before.

Reset
-----

``rst_ni`` clears both channels, the queues, the scheduler turn and the
report registers. Every burst in progress is dropped without a response, and
a write burst cut by the reset may have written some of its beats. During
reset, and afterwards until ``tcm_ready_i`` rises, ``awready``, ``wready`` and
``arready`` are low, and no valid and no TCM request is driven. The port
drives ``tcm_ready_i`` into the readies only, so a fall of ``tcm_ready_i``
in a burst stops new transfers but lets the open beats finish.

Verification
------------

The unit testbench (``dv/unit/slave``, ``make test-slave``) drives random
bursts of every type, size and length with random valid and ready delays on
both channels at once, and partial, full and empty strobes. Behavioral TCMs
with an arbiter stand-in grant at random, model a hart that takes cycles and
writes words (often the word held for a merge, also in its return cycle),
and produce slots in the slot-mode pattern, on pending ITCM writes as in
strict mode, or at random. Single and double errors are injected into
returned words and checked against the testbench's own SECDED model, built
from the column rule. Every TCM write is checked against the merge of the
testbench's memory at its grant, every read beat against the word read, and
every error report to the cycle. In some runs the hart writes the held word
in every cycle it owns and the port gets slot cycles only, and there every
partial beat must write within two slot periods of its read. Read bursts and write bursts use different
halves of each TCM in a run, so that every TCM read can be attributed to its
channel. Reads and writes of one word by the two channels at once are
therefore not exercised. Some runs end in a reset at a random point.
``make coverage-slave`` builds the same testbench with line coverage.
