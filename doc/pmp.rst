PMP check
=========

``ams_pmp`` decides whether one access may go ahead under the PMP entries
that the CSR file holds. It is purely combinational and has no state, so the
core places one copy wherever an address is checked and the answer is ready
in the same cycle. The sixteen entries are compared with the access at once,
and the lowest-numbered entry that matches decides.

Ports
-----

=================  ===  =======================  =====================================================
port               dir  type                     meaning
=================  ===  =======================  =====================================================
``cfg_i``          in   ``[ENTRIES-1:0][7:0]``   configuration bytes, as ``pmp_cfg_o`` of the CSR file
``addr_i``         in   ``[ENTRIES-1:0][31:0]``  ``pmpaddr`` values (address bits 33:2)
``priv_i``         in   ``priv_e``               privilege of the access
``check_addr_i``   in   ``[31:0]``               byte address
``check_size_i``   in   ``[1:0]``                0 byte, 1 half, 2 word
``check_exec_i``   in   ``logic``                instruction fetch
``check_read_i``   in   ``logic``                load
``check_write_i``  in   ``logic``                store
``allow_o``        out  ``logic``                the access may proceed
=================  ===  =======================  =====================================================

``ENTRIES`` is 16 in the core. Each configuration byte is laid out as in
``pmpcfg`` (see *Interface*), and the check reads its bits as given.
It does not rely on the CSR file's write rules (W cleared without R, bits 6:5
zero). For data, the caller passes the data privilege, which is ``MPP`` when
``mstatus.MPRV`` is set in M-mode. An access must be naturally aligned, which
the caller has already ensured, because a misaligned load or store traps
before the check matters.

Regions
-------

The grain is 4 bytes. Every region is a range of whole words, given by the
mode of the entry:

=====  ===========================================================================
mode   region
=====  ===========================================================================
OFF    none
TOR    ``pmpaddr[i-1] <= word < pmpaddr[i]``, with 0 as the base of entry 0
NA4    the word ``pmpaddr[i]``
NAPOT  ``2^(n+3)`` bytes, where n is the number of trailing ones of ``pmpaddr[i]``
=====  ===========================================================================

Here "word" is the access address shifted right by two. A TOR entry whose
base is at or above its top matches nothing. Note that a TOR entry takes its
base from the entry below whatever mode that entry has.

For NAPOT, the trailing ones and the zero above them are ignored, and the
remaining upper bits must equal the access's. For example, the whole 64 KiB
ITCM at 0x8000_0000 is one NAPOT entry with ``pmpaddr`` = 0x2000_1FFF (13
trailing ones, so 2^16 bytes). The values 0x1FFF_FFFF (4 GiB from 0) and
0x3FFF_FFFF (8 GiB from 0, the largest value the CSR file holds) both cover
the whole 32-bit space.

An entry matches when every byte of the access lies in its region. An access
that only partly overlaps the lowest-numbered entry it touches fails. With a
4-byte grain and naturally aligned accesses of at most 4 bytes, this case
cannot arise, because the access lies in one word and every region is made of
whole words. The hardware therefore compares only address bits 31:2 and
ignores ``check_size_i``.

Priority and privilege
----------------------

The lowest-numbered matching entry decides alone, so a small entry placed
below a larger one overrides it, and an entry placed above a larger one is
never used for the addresses they share. The permission is X for a fetch, R
for a load and W for a store.

=========  =================  =======================================
privilege  deciding entry     result
=========  =================  =======================================
M          none               allowed
M          L clear            allowed
M          L set              allowed only with the permission
U          none               refused
U          any                allowed only with the permission
=========  =================  =======================================

With every entry OFF, M-mode runs freely and U-mode can reach nothing.

Place in the pipeline
---------------------

Every check uses the settings and the privilege of the cycle it is made in.
No cycle is added, so the cost of every instruction is the same with and
without PMP entries, and every fault is taken when its instruction reaches
commit in WB.

===========================  =======================================  ======  =========  ==========
check                        where                                    copies  privilege  permission
===========================  =======================================  ======  =========  ==========
packets read by fetch        IF2, in ``ams_core``                     4       current    X
packets a BTIC hit supplied  cycle after the lookup, in ``ams_core``  6       current    X
load or store                MEM, in ``ams_backend``                  1       data       R or W
===========================  =======================================  ======  =========  ==========

Fetch checks both 32-bit words of each packet in IF2. The first read of a
stream takes two packets, so four copies are needed. A refused word marks its
two halfwords with an instruction access fault, and ``mtval`` is the address
of the first faulted halfword of the instruction, as for a fetch outside ITCM
(``pc``, or ``pc + 2`` when only the upper half of a 32-bit instruction is
refused). A hit bypasses IF2, so the packets it supplied, up to three, are
checked word by word in the cycle after the lookup (rule 1 of the second
review in *Interface*). The BTIC never stores a PMP fault. For example, a
routine that M-mode has called is in the BTIC, and a ``jal`` to it from
U-mode hits. The hit is checked with U-mode and faults at the target if U-mode
may not execute there. *Fetch path* gives the details, among them why a
refused jump is still predicted.

The data side checks the load or store in MEM, from the address registered
at the end of EX and the data privilege registered with it. It asks for the
word that holds the access. The grain is 4 bytes and the access is naturally
aligned, so the answer is the same, and the request is legal even for the
random contents of the register before its first reset. A misaligned access
or one outside the map is found in EX, makes no TCM access and is not checked,
and it traps when it reaches WB. A refused store writes
nothing, and a refused load writes no register. The fault is a load or store
access fault with the address in ``mtval``. The TCM read was already made in
EX, so a refused access still freezes the cycles an ITCM access freezes and
still reports an error in its word. When the word is also uncorrectable, the
error pulse is raised as well, since both faults have the same cause.

A write to any ``pmpcfg`` or ``pmpaddr`` register redirects fetch from WB,
as the timing page describes. Therefore no instruction that was fetched and
checked under the old settings runs after the write. The same holds for the
privilege, which only a trap, an interrupt or ``mret`` changes.

Misaligned accesses and split instructions
------------------------------------------

Two outcomes are left open by the RISC-V privileged specification, and the
hart makes these choices. Both are given by *Interface* and followed by the
reference model.

A misaligned load or store traps as misaligned (``mcause`` 4 or 6, ``mtval``
the address) wherever it points, also when the PMP would refuse its word.
The misalignment check comes first in the exception order, so the access
reads nothing, writes nothing and never reaches the bus, and the PMP check in
MEM only ever sees naturally aligned accesses. The specification allows this
order. *The RISC-V Instruction Set Manual, Volume II: Privileged
Architecture* (version 20211203), section 3.1.15, *Machine Cause Register*,
notes under its table of
synchronous exception priorities that a load or store address-misaligned
exception may have either higher or lower priority than a load or store
access fault. QEMU gives the access fault first, which is why
``pmp_misaligned`` is the one PMP program left out of the QEMU cross-check.

A 32-bit instruction at a halfword offset touches two 32-bit words, and fetch
checks each word on its own. The instruction runs when both words are
allowed. When only the upper word is refused it faults with ``mepc`` = ``pc``
and ``mtval`` = ``pc + 2``, and when the lower word is refused with ``mtval``
= ``pc``. Section 3.7.1 of the same manual, *Physical Memory Protection CSRs*,
under *Priority and Matching Logic*, allows a misaligned instruction fetch to
be split into several accesses that are checked one by one, and section
3.1.16, *Machine Trap Value Register*, asks that an instruction-fetch access
fault with variable-length instructions write the address of the faulting
portion to ``mtval`` while ``mepc`` points at the instruction. QEMU gives the
same outcome, and ``pmp_exec`` checks it against QEMU.

Implementation
--------------

Each entry computes its three candidate matches in parallel and the mode
selects one. The TOR compare ``word < pmpaddr[i]`` is made once per entry
and shared, because entry ``i+1`` uses its inverse as its lower bound. The
NAPOT mask comes from the address register alone. Bit ``b`` is ignored when
bits ``b-1:0`` of ``pmpaddr`` are all ones, so the mask is a set of AND
reductions without an adder. The permission of every entry for the requested
access is also ready before the compares settle. The priority select then
keeps the lowest match and picks its permission. Synthesis of the module
alone at the ASAP7 slow corner gives about 0.55 ns from the address to
``allow_o``, wire estimate included, well inside the half cycle (1.25 ns)
that the callers leave for it.

Verification
------------

``make test-pmp`` runs the testbench in ``dv/unit/pmp``. It compares
``allow_o`` on every access with a model in the testbench that applies the
rules byte by byte over 34-bit byte ranges, with its own region arithmetic
and a loop over the entries. The run covers:

* directed sets: all entries OFF, every lock and permission setting of one
  region, a NAPOT entry of every size from 8 bytes to the whole space, TOR
  chains with equal and falling bounds and the extreme values, and an inner
  region inside an outer one in either priority order;
* 2,000 random sets per seed built around a few shared addresses, so that
  regions overlap, with random locks and permissions and some reserved bits
  set;
* addresses near the edges of every region, both privileges, fetch, load and
  store, and every access size.

The testbench counts the cases it reaches and fails when a goal is missed,
for example every NAPOT size deciding, every entry index deciding, several
entries matching, the first word past a region, an address in the gap of an
empty TOR entry, and M-mode refused by a locked entry. It runs on six seeds
with 16 entries, on two seeds with 4 entries, and once under Verilator with
line coverage. The target also runs the synthesis front end's elaboration
check on the module alone.

The programs in ``dv/tests/cases/pmp`` run on the whole design in the
top-level suite. They check their own traps and memory contents:

* ``pmp_data``: U-mode loads and stores of every size against NA4, TOR
  (bounds, and base above top) and NAPOT entries, an entry hidden behind a
  larger one, a word without permissions in front of a larger region, ITCM
  as execute only, and M-mode through entries that are not locked;
* ``pmp_misaligned``: misaligned loads and stores of words the PMP refuses,
  in U-mode in DTCM and ITCM and in M-mode under a locked entry, each
  trapping as misaligned with nothing read or written;
* ``pmp_exec``: U-mode execute refused on targets that M-mode cached in the
  BTIC, per word within a packet, on the upper half of a 32-bit instruction,
  on packets read in sequence, on a target first filled from U-mode, and on
  refused jumps;
* ``pmp_lock``: M-mode under locked entries for loads, stores and fetches, a
  routine locked after it was cached, and the locks on the registers;
* ``pmp_mprv``: M-mode data with MPRV and MPP = U or M, fetch unaffected, and
  ``mret`` into U-mode clearing MPRV.

The reference model applies the same checks, so every refused access is also
compared as a trap at its cycle, and ``make model-pmp`` runs the programs on
the model alone. ``make qemu-check`` compares every PMP program except
``pmp_misaligned`` with QEMU, commit by commit.

The checker ``ams_pmp_checker`` is bound to every copy in simulation. Since
the module has no clock, its checks are deferred immediate assertions. They
check that the access is naturally aligned with a legal size and a privilege
of M or U, that ``allow_o`` is known, that with every entry OFF the answer
follows the privilege, that M-mode is refused only where a locked entry lacks
the permission, and that U-mode is allowed only where some entry grants it.
