TCM subsystem
=============

The TCM subsystem holds the memory side that fetch, the load-store unit and
the slave port share: the two TCMs with their RAMs, one arbiter per TCM, the
initializer, the error capture registers, the scrubbers and the slot counter.
The TCMs store and return raw 72-bit words. Every requester encodes what it
writes and decodes what it reads with the SECDED blocks described below, so
the TCM side never sits in a requester's data path.

Word layout and code
--------------------

A TCM word is ``{check[7:0], data[63:0]}``: data in bits 63:0 and check bits
in bits 71:64. The code is a (72,64) Hsiao code given by one 8-bit column
``h_i`` for every data bit ``i``:

* ``h_0`` to ``h_55`` are the 56 byte values of weight 3 in ascending order
  (0x07, 0x0B, 0x0D, 0x0E, 0x13, ...).
* ``h_56`` to ``h_63`` are the first eight byte values of weight 5 in
  ascending order (0x1F, 0x2F, 0x37, 0x3B, 0x3D, 0x3E, 0x4F, 0x57).

========  =======================================
bits      columns ``h_i`` in hex, ``i`` ascending
========  =======================================
0 to 7    07 0B 0D 0E 13 15 16 19
8 to 15   1A 1C 23 25 26 29 2A 2C
16 to 23  31 32 34 38 43 45 46 49
24 to 31  4A 4C 51 52 54 58 61 62
32 to 39  64 68 70 83 85 86 89 8A
40 to 47  8C 91 92 94 98 A1 A2 A4
48 to 55  A8 B0 C1 C2 C4 C8 D0 E0
56 to 63  1F 2F 37 3B 3D 3E 4F 57
========  =======================================

Check bit ``j`` is the XOR of the data bits ``i`` whose column ``h_i`` has
bit ``j`` set. Equivalently, the check byte is the XOR of the columns of all
data bits that are one, so data 1 encodes to check 0x07 and data 0 to check
0. The syndrome of a word is the check byte recomputed from its data XOR its
stored check byte, and it decides the outcome:

=============================  ==========================================  =================================
syndrome                       meaning                                     outputs
=============================  ==========================================  =================================
zero                           no error                                    neither flag
equal to some ``h_i``          data bit ``i`` is flipped, it is corrected  ``corrected_o``
weight 1                       a check bit is flipped, the data is good    ``corrected_o``
anything else                  double error or worse                       ``uncorrectable_o``
=============================  ==========================================  =================================

Weight-3 and weight-5 columns never have weight 1, so the cases do not
overlap. Every double error gives a syndrome of even weight and non-zero,
which is never a column and never weight 1.

=========================  =====================================================
module                     job
=========================  =====================================================
``ams_secded_enc``         ``data_i[63:0]`` to ``word_o[71:0]``
``ams_secded_syndrome``    ``word_i[71:0]`` to ``syndrome_o[7:0]``
``ams_secded_correct``     ``word_i`` and ``syndrome_i`` to ``data_o[63:0]``,
                           ``corrected_o`` and ``uncorrectable_o``
``ams_secded_dec``         syndrome and correction in one, all outputs
=========================  =====================================================

The syndrome and the correction are separate modules so that fetch can place
them in different stages. The XOR masks of the check bits and the columns
live in ``ams_secded_pkg``, a constant table that
``rtl/tcm/gen_secded_table.py`` writes from the rule above.

Banks and the RAM wrapper
-------------------------

ITCM is 8192 words in two banks of 4096, split by byte address bit 3. A TCM
word address ``w`` (byte offset divided by 8) lies in bank ``w[0]`` (1 is the
odd bank) at index ``w[12:1]``. DTCM is one bank of 4096 words at index
``w[11:0]``, and bit 12 of a DTCM word address is ignored.

Each bank is an ``ams_ram72``: one port, synchronous read, read data on
``rdata_o`` in the cycle after the read and held until the next read. After a
write ``rdata_o`` is not defined. For synthesis every 2048 words form a row of
two 39-bit ``fakeram7_2048x39`` macros side by side (bits 38:0 in the low
macro, bits 71:39 in the high one with six bits unused), so a bank has two
rows, and the row of a read is selected by a flop loaded on the read.

The TCM read data outputs (``even_rdata_o``, ``odd_rdata_o``, ``rdata_o``)
are the RAM outputs themselves. A requester knows from its own grant which
bank and which cycle to look at.

Initializer
-----------

After ``rst_ni`` every word of every bank is written with ``72'h0``, which is
zero data with valid check bits. All banks are written in parallel, one index
a cycle, so the initializer takes 4096 cycles. Nothing else is granted while
it runs, and a request that arrives then is simply not granted.

Number the rising clock edges from the first one that samples ``rst_ni``
high (edge 1). Index ``k`` is written at edge ``k+1``, and ``init_done_o``
rises at edge 4096 and stays high until ``rst_ni`` is asserted again. The
cycle that starts at edge 4096 is the first one in which a request is
granted. While ``rst_ni`` is low the RAMs see a write of ``72'h0`` to index 0,
which the initializer repeats anyway.

Arbitration
-----------

Each TCM has one arbiter, and exactly one requester owns the TCM in a cycle.
The grant is combinational in the request cycle, and a requester that is not
granted repeats its request. Priority, highest first:

====  =====================================  ==========================
rank  requester                              grant
====  =====================================  ==========================
1     initializer                            internal
2     slave port, in its slot (``slot_i``)   ``slave_gnt_o``
3     core data access                       ``data_gnt_o``
4     fetch (ITCM only)                      ``fetch_gnt_o``
5     slave port, outside its slot           ``slave_gnt_o``
6     scrubber                               internal
====  =====================================  ==========================

Fetch and core data requests are ignored while ``hart_block_i`` is high. A
fetch grant reads the even bank, the odd bank or both, as ``even_en`` and
``odd_en`` ask. Every other requester reaches one word. A core data access to
ITCM owns both banks for its cycle, even though it uses one, and so does the
slave port. The slot counter (``ams_slot_counter``) counts clock cycles from
0 after ``rst_ni``, wrapping at 16. ``slot_o`` is high when the count is 15
and either slot mode is on (``slot_mode_i``) or the slave port holds an ITCM
write (``itcm_write_pending_i``), because slave writes into ITCM wait for a
slot in both modes.

``snoop_o`` carries the write granted in this cycle, with ``req`` and ``we``
set and the word address and write data. It is all zero in a cycle without a
granted write. Scrub writes appear on it, and initializer writes do not.

Requesters that meet on one word
--------------------------------

When two requesters want one word in the same cycle, the higher one is
granted and the other repeats. What each sees follows from the order of the
two accesses:

* A read that loses to a write reads the new data when it is granted later.
  A write that loses to a read is written after it, so the reader has the old
  data.
* Two plain writes land in grant order, so the word ends with the lower
  requester's data.
* A requester that holds the word for a read-modify-write merges the
  winner's write from ``snoop_o`` into its held copy, and writes its merge
  later without reading again (see below).
* A queued scrub that meets a write is dropped, and one that meets a read
  waits. The reader gets the word with its single error and corrects it
  itself. Its report does not load a second scrub, because the queue is full.
* Nothing meets the initializer, since nothing else is granted while it runs.
  A request held through the initializer is granted in the first free cycle,
  by the same priority.

For example, a core store holds a DTCM word and asks for its write in a slot
cycle in which the slave port writes the same word. The slave port is
granted, the store takes the slave data from ``snoop_o`` into its held copy,
and its write in the next cycle keeps both updates.

Read-modify-write rule
----------------------

Core stores and slave partial writes are read-modify-writes. A requester that
holds a word between its read and its write updates its held copy with every
write to that word granted to another requester (seen on ``snoop_o``),
starting in the cycle its read data returns, and writes its merge without
reading again. No merge is therefore ever written over a newer write, and a
requester that loses cycles to a stream of writes on its word still finishes
as soon as it is granted once more. The scrubber follows the same rule in its
simpler form: it drops its write when another one reaches the word.

Error reports and capture
-------------------------

Every requester that reads a word with a non-zero syndrome reports it on its
``tcm_ecc_report_t`` input, once: valid, the uncorrectable flag, the word
address (for ITCM bit 0 is the bank), the syndrome and the corrected data. A
report must come no later than two cycles after the read grant. Reports are
ranked data, fetch even, fetch odd, slave (DTCM: data, slave).

The capture register (``capture_o``) holds:

=================  ====  ===============================================
field              bits  meaning
=================  ====  ===============================================
``valid``          1     a report was captured since the last clear
``uncorrectable``  1     the captured report was uncorrectable
``overflow``       1     at least one report was not captured
``addr``           13    word address of the captured report
``syndrome``       8     syndrome of the captured report
=================  ====  ===============================================

The first report after a clear is captured. When several arrive in that
cycle, the highest ranked one is captured and overflow is set. A report that
finds the register valid sets overflow and changes nothing else.
``capture_clear_i`` clears the register, and a report in the same cycle is
captured as the first one after the clear. ``corrected_o`` is high in every
cycle in which at least one report is valid and not uncorrectable, so it
counts at most one event per TCM a cycle.

Scrubber
--------

Each TCM has one scrubber with room for one scrub. At the end of a cycle in
which it is empty, the highest ranked report that is valid and not
uncorrectable loads it with the word address and the corrected data. It then
asks for the TCM with the lowest priority and writes the data, re-encoded, in
the first cycle no other requester takes the TCM. It is dropped, without a
write, if another write to its word is granted before then.

The reported data may be older than the word, because the reporter read it up
to two cycles earlier. So a report is not loaded when its word was written in
the report cycle or the cycle before. Such a report is still captured, and
the next read of the word reports the error again if it is still there. A
scrub therefore never writes a word that was written after the read behind
its report.

Simulation model and backdoor
-----------------------------

Without ``SYNTHESIS`` the RAM wrapper is a behavioral model. Its storage is
the unpacked array ``mem`` (``logic [71:0] mem[WORDS]``), filled with random
words from ``$urandom`` at time 0, so the simulator seed decides the start
contents. Testbenches reach it through three functions.

* ``function void backdoor_write(int unsigned index, logic [71:0] word)``
  writes a raw word.
* ``function logic [71:0] backdoor_read(int unsigned index)`` returns a raw
  word.
* ``function void flip_bit(int unsigned index, int unsigned bit_index)``
  inverts one bit of a word.

The instances are ``u_itcm.u_ram_even``, ``u_itcm.u_ram_odd`` and
``u_dtcm.u_ram``. A backdoor write must carry valid check bits unless an
error is intended.

Assertions
----------

Bound checkers (``ams_itcm_checker``, ``ams_dtcm_checker``,
``ams_tcm_scrub_checker``) check that at most one requester is granted per
TCM and cycle, that every grant answers a request, that no hart request is
granted while ``hart_block_i`` is high, that nothing is granted during the
initializer and that ``init_done_o`` rises exactly 4096 edges after reset,
that ``snoop_o`` shows exactly the granted writes, and that a scrub never
writes a word that another requester wrote after the scrub was loaded.

Verification
------------

``make test-tcm`` runs ``dv/unit/tcm/tb_tcm.sv`` on eight fixed seeds and
``dv/unit/tcm/tb_ram72.sv`` on two. The
testbench carries its own model of the rules on this page and checks every
grant, the snoop, the read data, the capture register and ``corrected_o`` in
every cycle, and the contents of every word after each initializer run and at
the end. Its traffic:

* Random requests from fetch, core data and the slave port on both TCMs,
  including read-modify-writes that follow the snoop rule and check their
  held copy against the model when they write.
* Single and double errors injected with ``flip_bit``, reported by the
  testbench requesters as the real ones do (fetch two cycles after the grant).
* Hart blocking, slot mode and capture clears at random.
* Phases on one or two words, so that every pair of requesters meets on one
  word in one cycle (counted, and the test fails if a pair never met).
* Resets in mid-traffic and inside the initializer, with requests held
  through the initializer into its first free cycle.
* A slave read-modify-write in slot mode against a core store on the same
  word every cycle, which must finish within two slots, and a scrub that
  waits through slots under a store stream.
* The SECDED blocks against a column table built in the testbench: encoding
  of every single data bit and random data, every single-bit error on 24
  words, 4000 random double errors, and all 256 syndromes into the
  correction block.

``dv/unit/tcm/tb_ram72.sv`` runs the synthesis build of the RAM wrapper, at
4096 and 2048 words, on a behavioral model of the macro and checks every read
against its own array, including read data held through idle cycles. Both
testbenches also compile and run under Verilator for coverage.
