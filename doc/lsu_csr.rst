Load-store unit and CSR file
============================

The load-store unit (``ams_lsu``) serves the one memory operation a cycle
that pipe 1 sends down. It reads the 64-bit TCM word in EX, corrects and
aligns it in MEM, and writes a store back in the same MEM cycle, so every TCM
store is a read-modify-write of one word. The CSR file (``ams_csr``) answers
the CSR instruction in WB and holds the privilege, trap, counter and PMP
state.

Load path
---------

In EX the unit looks at the byte address that the back end has added and
decides what to do with it.

==============================================  ==========================================
address                                         EX result
==============================================  ==========================================
half not on an even address, word not on a      ``ex_misaligned_o``, no request
multiple of 4
0x8000_0000 to 0x8000_FFFF (ITCM)               read request on the ITCM port, ``ex_itcm_o``
0x8010_0000 to 0x8010_7FFF (DTCM)               read request on the DTCM port
0x4000_0000 to 0x7FFF_FFFF (peripherals)        ``ex_periph_o``, no request
anything else                                   ``ex_fault_o``, no request
==============================================  ==========================================

The word address sent to the TCM is the byte address bits 15:3 for ITCM, where
bit 0 of the word address (byte address bit 3) picks the even or odd bank, and
bits 14:3 for DTCM. A peripheral access goes on to WB, where the back end
hands it to the master port. The four EX flags are plain decodes of the op on
the EX inputs, qualified by ``ex_valid_i`` only, while the request itself is
also qualified by ``en_i``.

In MEM the raw word comes back on the read data bus of the TCM, from the odd
or even ITCM bank as the registered address says. ``ams_secded_dec`` corrects
it in the same cycle, so a corrected word costs nothing. The selected 32-bit
half, half-word or byte is then extended by sign or zero and leaves on
``mem_load_data_o`` at the end of MEM.

MEM also has the access checked against the PMP, a peripheral access
included. The unit registers the address and the data privilege
(``ex_priv_i``) at the end of EX and shows the word address, the privilege and
whether the op reads or writes on the ``mem_check_*`` outputs. The copy of ``ams_pmp`` in ``ams_backend`` answers on
``mem_check_allow_i`` in the same cycle. A refusal raises ``mem_pmp_fault_o``,
and the back end turns it into a load or store access fault at commit.

Store path
----------

A store reads its word in EX exactly like a load. In MEM the store data is
replicated into every lane of its size, the byte enables from the size and
address bits 2:0 pick the lanes to replace in the corrected word, and
``ams_secded_enc`` computes fresh check bits for the merge. The write request
goes out in the same MEM cycle unless one of these holds:

* ``mem_kill_i`` is high, because a trap or another WB redirect flushes the
  store;
* the read returned an uncorrectable word (``mem_ecc_fault_o``), so the store
  takes an access fault and nothing is written;
* the PMP refused the store (``mem_pmp_fault_o``), which is also an access
  fault;
* ``en_i`` is low, in which case the store waits for the next enabled cycle.

The back end never sends a memory op into EX in the cycle after a store, so
the store's write and a read never meet on one TCM. The bound checker asserts
it.

Frozen cycles and the held copy
-------------------------------

When ``en_i`` is low every register of the unit holds and no request is made.
The op in EX is presented again in the next enabled cycle, and the op in MEM
completes then.

A frozen cycle between a read and its MEM cycle needs care, because the read
data bus shows the word only in the cycle right after the read. The unit
therefore copies the word into a held register in the first frozen cycle and
takes it from there in MEM. In every frozen cycle it also watches the TCM's
snoop port, and a write granted to the same word by another requester replaces
the held copy. A store then merges into the newest contents and never reads
again, so it can never write its merge over a newer write.

For example, with slot mode on, a store to DTCM word 0x10 reads in cycle 14.
Cycle 15 is the slave port's slot, the hart is frozen and the slave port
writes word 0x10 with new data. The unit holds the slave's word, and in cycle
16 it merges the store's bytes into that word and writes the result.

A load follows the same rule, so a load whose MEM cycle comes after a frozen
cycle returns the word as it is after any write made in the frozen cycles. The
order between a load and a slave write is free anyway.

Error outcomes
--------------

The decoder result of MEM decides what happens and what is reported to the
TCM on ``itcm_ecc_o`` or ``dtcm_ecc_o``.

===================  ==================================  =====================================
word read            load                                store
===================  ==================================  =====================================
clean                data                                merge written
single-bit error     corrected data, report              corrected merge written, report
double error         ``mem_ecc_fault_o``, report with    ``mem_ecc_fault_o``, nothing written,
                     ``uncorrectable``                   report with ``uncorrectable``
===================  ==================================  =====================================

A report goes out once, in the enabled MEM cycle, with the word address and
the syndrome. Its data field is what the scrubber would write back. For a load
or a store that does not write, that is the corrected word. For a store that
writes, it is the merged word, which is what the word holds once the write is
done. We do this so that a scrub queued by the report can never bring back the
bytes the store just replaced, whatever the scrubber does with a write in the
same cycle. A flushed op (``mem_kill_i``) still reports its error, because the
read did happen and the word is still bad.

Checker
-------

``ams_lsu_checker`` is bound to the unit in simulation and asserts that at
most one request is made to each TCM in a cycle, that no request is made while
``en_i`` is low, that a core data request is refused only in the cycle before
the hart's reset (when its requests are blocked), that a store's read
is followed by its write in the next enabled cycle unless it is killed, its
word is uncorrectable or the PMP refused it, that a refused store never
writes, and that the held copy is used only after a frozen cycle.

CSR file
--------

The file is split into four modules.

=====================  ============================================================
module                 contents
=====================  ============================================================
``ams_csr``            address decode, read mux, access checks, refetch set,
                       ``mstatus``, privilege, trap entry and ``mret``, the other
                       machine registers, ``mtcmarb``, the capture clears
``ams_csr_counters``   ``mcycle``, ``minstret`` and ``mhpmcounter3`` to ``6``
``ams_csr_pmp_regs``   ``pmpcfg0`` to ``3`` and ``pmpaddr0`` to ``15`` with their locks
``ams_csr_float``      ``fflags`` and ``frm``, also read and written as ``fcsr``
=====================  ============================================================

The access is decoded in one flat case on the 12-bit address. Its result gives
the read value and whether the CSR exists. The illegal flag is then the OR of
four terms: the CSR does not exist, the privilege is below address bits 9:8, a
write goes to a read-only address (bits 11:10 equal to 11), or a user-mode read
of a counter shadow finds its ``mcounteren`` bit clear. Only the counter
shadows need more than the address and the privilege, which keeps this path
short, since WB also carries the multiplier's final add.

A write is applied at the end of the WB cycle when the access is valid, legal
and writing, ``en_i`` is high and no exception or ``mret`` is taken in the same
cycle. The set and clear forms combine the operand with the read value, and
each field then keeps its own write rule (WARL fields keep the old value for
an unsupported one). ``csr_refetch_o`` is raised for a legal write to
``mstatus``, ``mstatush``, ``mie``, the PMP registers, or any address in
0x7C0 to 0x7FF and 0xBC0 to 0xBFF. A write to ``mitcmerr`` or ``mdtcmerr``
pulses the matching capture clear in the WB cycle itself, so the TCM clears
the capture at the end of that cycle.

The debug CSRs (``dcsr``, ``dpc``, ``dscratch0``) and the breakpoint
comparators (``mbpaddr0`` to ``3``, ``mbpctrl``) live in ``ams_debug``. As
for the interrupt controller, the file decodes their ranges (0x7B0 to 0x7BF
and 0x7E0 to 0x7EF), takes ``debug_csr_hit_i`` as the existence flag and
``debug_csr_rdata_i`` as the value, and passes a legal write on with
``debug_csr_we_o``. The debug unit reports the three debug CSRs only while
the hart is halted. The privilege is a register of its own. Debug entry sets
it to M and a resume to ``dcsr.prv``, and neither can meet a trap or an
``mret`` in the same cycle.

Trap entry and ``mret`` are applied on top of a write of the same cycle. An
exception belongs to the instruction in WB, so its write is dropped. An
interrupt (``trap_interrupt_i``) lets the instruction complete, so its write
lands first and trap entry saves the written ``mstatus.MIE`` into ``MPIE``.

Counters
~~~~~~~~

``mcycle`` counts every cycle in which ``run_i`` is high, frozen cycles
included, and reads 0 in the cycle in which ``run_i`` rises. ``mhartid`` is
taken from ``hart_id_i`` in that same cycle.

The counters follow these rules, which the reference model must share.

* A write in WB cycle ``w`` gives the written half the written value in
  ``w+1``. The other half of ``mcycle`` and of the event counters carries on
  counting in that cycle.
* ``minstret`` does not count the cycle in which either half is written, so
  the writing instruction is not counted.
* ``minstret``, ``mhpmcounter3`` (BTIC misses) and ``mhpmcounter4`` (EX
  redirects) count only in enabled cycles, because they count commits.
* ``mhpmcounter5`` (corrected TCM errors) and ``mhpmcounter6`` (slave slots)
  count in every cycle, frozen ones included, because slave slots and many
  corrected errors happen while the hart is frozen.
* A write of ``mcountinhibit`` in WB cycle ``w`` takes effect from ``w+1``.
  A counter stopped in ``w`` has still advanced once when it is read in
  ``w+1``, and holds from then on.

``mhpmcounter6`` counts the slot cycles in which the slave port was granted
ITCM or DTCM. ``ams_top`` forms the event from its slot signal and the two
slave grants and passes it down on ``slot_used_i``. A slot that the slave
port leaves unused, which happens in slot mode, is not counted, and a cycle
in which the port is granted both TCMs counts once. A partial write into
ITCM takes two slots and counts two. For example, in slot mode with the slave
port idle the counter stands still while ``mcycle`` runs on, and in strict
mode it counts the slots that the port's ITCM writes open. The reference model
marks reads of this counter as unknown, so no program checks its value.

Float CSRs
~~~~~~~~~~

``fflags`` (0x001), ``frm`` (0x002) and ``fcsr`` (0x003) are open to U-mode,
and the debug register port reaches them by number like every other CSR.
Both resets clear them.

==========  ===========================================================
CSR         fields
==========  ===========================================================
``fflags``  [4:0] NV, DZ, OF, UF, NX
``frm``     [2:0] rounding mode, any value can be written
``fcsr``    [7:5] ``frm``, [4:0] ``fflags``
==========  ===========================================================

Bits above these read 0 and ignore writes. A float op that commits ORs its
flags into ``fflags`` through ``fflags_set_i`` at the end of its commit cycle,
on top of a CSR write in the same cycle, because the float op is then the
younger of the two. ``frm_o`` goes to ID and EX, where the dynamic rounding
mode is resolved. ``mstatus.FS`` and ``SD`` stay 0, and ``misa`` is unchanged.

PMP registers
~~~~~~~~~~~~~

Each configuration byte stores R, W, X, A and L, with bits 6:5 reading 0 and
W cleared when R is clear. A locked entry ignores writes to its configuration
byte and its address, and a locked entry in TOR mode also protects the address
register of the entry below it. A lock is cleared by the hart reset only. The
address registers keep bits 29:0, so bits 31:30 read 0. ``pmp_cfg_o`` and
``pmp_addr_o`` drive the stored values to the checks in fetch and in the
load-store unit (see *PMP check*).

Tests
-----

Two unit tests live in ``dv/unit/lsu``. ``make test-lsu`` runs ``ams_lsu``
with its checker against behavioral TCMs whose read data bus shows noise in
every cycle without a read. A model of the slave port reads and writes words
that the core uses, mostly in frozen cycles, and the testbench flips one or two
bits of the word before an op reads it. The expected values come from the
testbench's own reference memory and its own SECDED code built from the column
rule, and the whole storage is compared with the reference at the end. Resets
fall in mid-traffic. ``make test-csr`` runs ``ams_csr`` against a model of the
CSR rules written in the testbench, with random accesses in both privilege
modes, traps, ``mret``, frozen cycles, counter events and PMP locks, and
compares every read, flag and output. Both run on three seeds and once from a
random initial state, and both also build under Verilator.
