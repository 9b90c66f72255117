Interface specification
=======================

Amidships-MCU is one RV32IMC hart (Zicsr, Zifencei, M and U modes) with a
64 KiB instruction TCM and a 32 KiB data TCM, both protected by SECDED. It
talks to the rest of the chip through an AXI4 master for peripherals, an AXI4
slave that gives DMA and boot access to both TCMs, interrupt lines and a
core-side debug port. This page specifies what is seen at those ports and in
the CSRs, fully enough to verify the block from it. The cost of every
instruction is specified in *Timing*, and the split into modules in
*Microarchitecture*.

Everything on this page is built and wired into the top level.

Parameters
----------

=====================  =======  ======  =================================================
parameter              default  proofs  meaning
=====================  =======  ======  =================================================
``BTIC_ENTRIES``       16       4       BTIC entries
``FETCH_QUEUE_DEPTH``  4        2       fetch queue depth in packets
``NUM_IRQ``            64       8       interrupt sources, a multiple of 8
``S_AXI_ID_W``         4                ID width of the slave port
``LOCKSTEP``           1                1 builds the checker hart and the lockstep unit
=====================  =======  ======  =================================================

The timing rules hold at the default sizes. The proof sizes serve the proofs;
with a queue of two packets instructions can issue later than *Timing* gives.

Ports
-----

One clock, ``clk_i``, drives the whole block, both AXI ports included. Every
port is sampled or driven at its rising edge, except ``rst_ni``,
``core_rst_ni`` and ``irq_i``, which are asynchronous and synchronized inside.

The column *in reset* gives what an output drives from the second cycle of
``rst_ni`` on. The debug and status outputs drive the same while only the
hart is in reset, and the AXI ports keep working through a core reset (see
*Core reset*). An output with an empty entry carries no meaning in reset, in
the way an AXI payload carries none while its valid is low.

Clock, resets and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  =====  =====  ===================================================
port                dir    width  meaning
==================  =====  =====  ===================================================
``clk_i``           in     1      core clock, 400 MHz
``rst_ni``          in     1      system reset, active low, asynchronous
``core_rst_ni``     in     1      hart reset, active low, asynchronous
``boot_addr_i``     in     32     first fetch address, sampled when the hart starts
``hart_id_i``       in     32     value of ``mhartid``, sampled when the hart starts
==================  =====  =====  ===================================================

Interrupts
~~~~~~~~~~

==================  =====  =========  ================================================
port                dir    width      meaning
==================  =====  =========  ================================================
``irq_i``           in     NUM_IRQ    interrupt sources, asynchronous, each passed
                                      through a two-flop synchronizer inside
==================  =====  =========  ================================================

A line is seen from the first cycle in which the synchronizer's second flop
holds its new value. That cycle is cycle 0 of the request, and it begins with
the second rising edge that samples the new value. A pulse shorter than a
clock cycle may be missed. The section *Interrupts* below gives what follows.

The synchronizers are reset with the hart and sample nothing while it is in
reset. For a line held high through a core reset, number the edges from the
first one that samples ``core_rst_ni`` high (edge 1). The hart's reset is
released at edge 3, the synchronizer's second flop takes the line at edge 5,
and cycle 0 of the request is thus cycle 1 of the hart when the initializer
has finished.

Peripheral bus (AXI4 master)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ports carry their AXI4 meaning, and the port's behaviour is given under
*Bus ports* below. The last column gives the values the port drives.

=====================  =====  =====  ============================================  ========
port                   dir    width  value                                         in reset
=====================  =====  =====  ============================================  ========
``m_axi_awvalid_o``    out    1                                                    0
``m_axi_awready_i``    in     1
``m_axi_awid_o``       out    1      0
``m_axi_awaddr_o``     out    32     byte address of the store
``m_axi_awlen_o``      out    8      0, a single beat
``m_axi_awsize_o``     out    3      0, 1 or 2 for a byte, half or word
``m_axi_awburst_o``    out    2      INCR
``m_axi_awlock_o``     out    1      0
``m_axi_awcache_o``    out    4      0
``m_axi_awprot_o``     out    3      bit 0 set for M-mode data privilege, bits
                                     2:1 zero
``m_axi_wvalid_o``     out    1      high together with ``awvalid``                0
``m_axi_wready_i``     in     1
``m_axi_wdata_o``      out    32     store data in its byte lanes
``m_axi_wstrb_o``      out    4      strobes of those lanes
``m_axi_wlast_o``      out    1      1
``m_axi_bvalid_i``     in     1
``m_axi_bready_o``     out    1                                                    0
``m_axi_bid_i``        in     1      not used
``m_axi_bresp_i``      in     2
``m_axi_arvalid_o``    out    1                                                    0
``m_axi_arready_i``    in     1
``m_axi_arid_o``       out    1      0
``m_axi_araddr_o``     out    32     byte address of the load
``m_axi_arlen_o``      out    8      0, a single beat
``m_axi_arsize_o``     out    3      0, 1 or 2 for a byte, half or word
``m_axi_arburst_o``    out    2      INCR
``m_axi_arlock_o``     out    1      0
``m_axi_arcache_o``    out    4      0
``m_axi_arprot_o``     out    3      as ``awprot``
``m_axi_rvalid_i``     in     1
``m_axi_rready_o``     out    1                                                    0
``m_axi_rid_i``        in     1      not used
``m_axi_rdata_i``      in     32     load data in its byte lanes
``m_axi_rresp_i``      in     2
``m_axi_rlast_i``      in     1      not used
=====================  =====  =====  ============================================  ========

TCM access (AXI4 slave)
~~~~~~~~~~~~~~~~~~~~~~~

The ports carry their AXI4 meaning. The port's behaviour is summarized under
*Bus ports* below and given in full in *AXI4 slave port*.

=====================  =====  ==========  ========
port                   dir    width       in reset
=====================  =====  ==========  ========
``s_axi_awvalid_i``    in     1
``s_axi_awready_o``    out    1           0
``s_axi_awid_i``       in     S_AXI_ID_W
``s_axi_awaddr_i``     in     32
``s_axi_awlen_i``      in     8
``s_axi_awsize_i``     in     3
``s_axi_awburst_i``    in     2
``s_axi_awlock_i``     in     1
``s_axi_awcache_i``    in     4
``s_axi_awprot_i``     in     3
``s_axi_wvalid_i``     in     1
``s_axi_wready_o``     out    1           0
``s_axi_wdata_i``      in     64
``s_axi_wstrb_i``      in     8
``s_axi_wlast_i``      in     1
``s_axi_bvalid_o``     out    1           0
``s_axi_bready_i``     in     1
``s_axi_bid_o``        out    S_AXI_ID_W
``s_axi_bresp_o``      out    2
``s_axi_arvalid_i``    in     1
``s_axi_arready_o``    out    1           0
``s_axi_arid_i``       in     S_AXI_ID_W
``s_axi_araddr_i``     in     32
``s_axi_arlen_i``      in     8
``s_axi_arsize_i``     in     3
``s_axi_arburst_i``    in     2
``s_axi_arlock_i``     in     1
``s_axi_arcache_i``    in     4
``s_axi_arprot_i``     in     3
``s_axi_rvalid_o``     out    1           0
``s_axi_rready_i``     in     1
``s_axi_rid_o``        out    S_AXI_ID_W
``s_axi_rdata_o``      out    64
``s_axi_rresp_o``      out    2
``s_axi_rlast_o``      out    1
=====================  =====  ==========  ========

Debug (core side)
~~~~~~~~~~~~~~~~~

========================  =====  =====  ===================================================  ========
port                      dir    width  meaning                                              in reset
========================  =====  =====  ===================================================  ========
``dbg_halt_req_i``        in     1      halt request, a level
``dbg_resume_req_i``      in     1      resume request
``dbg_halted_o``          out    1      the hart is halted                                   0
``dbg_running_o``         out    1      the hart's reset is released, its requests are       0
                                        not blocked and it is not halted
``dbg_havereset_o``       out    1      the hart has been reset since the last               1
                                        acknowledge
``dbg_ackhavereset_i``    in     1      clears ``dbg_havereset_o``
``dbg_reg_req_i``         in     1      register access request
``dbg_reg_we_i``          in     1      the access is a write
``dbg_reg_regno_i``       in     16     register number (debug specification numbering)
``dbg_reg_wdata_i``       in     32     write data
``dbg_reg_rdata_o``       out    32     read data, valid with ``done``
``dbg_reg_done_o``        out    1      one-cycle pulse, the access has finished             0
``dbg_reg_error_o``       out    1      the access failed, valid with ``done``
========================  =====  =====  ===================================================  ========

``dbg_running_o`` is also high in the cycles in which the hart waits for the
TCM initializer. The section *Debug* below gives the behaviour.

Status
~~~~~~

========================  =====  =====  =====================================================  ========
port                      dir    width  meaning                                                in reset
========================  =====  =====  =====================================================  ========
``sleep_o``               out    1      high in every cycle in which a ``wfi`` waits in WB     0
``ecc_uncorrectable_o``   out    1      one-cycle pulse in the cycle after an uncorrectable    0
                                        TCM error causes a trap, or turns an interrupt
                                        entry into an instruction access fault
========================  =====  =====  =====================================================  ========

A ``wfi`` whose wake, take or halt is due no longer waits, in a frozen cycle
too.

Lockstep
~~~~~~~~

These ports serve the chip's safety controller, which runs on ``clk_i``. The
section *Delayed lockstep* below gives the behaviour.

=========================  =====  =====  ================================================  ========
port                       dir    width  meaning                                           in reset
=========================  =====  =====  ================================================  ========
``lockstep_error_o``       out    1      the two harts have differed since the last        0
                                         clear
``lockstep_groups_o``      out    8      the groups that differed since the last clear     0
``lockstep_clear_i``       in     1      clears the error and the groups
``lockstep_test_i``        in     1      comparator self-test, a level
``lockstep_test_fail_o``   out    1      the last self-test failed                         0
=========================  =====  =====  ================================================  ========

Clock and resets
----------------

The block has two reset domains. ``rst_ni`` resets everything. ``core_rst_ni``
resets the hart alone, so that a DMA master can load firmware into the TCMs
through the slave port while the hart is held in reset.

System reset
~~~~~~~~~~~~

``rst_ni`` is asserted asynchronously and released through a two-flop reset
synchronizer. While it is asserted the TCM arbiters, the initializer, the
scrubbers, the error capture registers, the slot counter and the slave port
are in reset, and the hart is held in reset as well, whatever ``core_rst_ni``
does. The TCM contents are not cleared by the reset itself.

A burst that the slave port has open when ``rst_ni`` is asserted is dropped
without a response, and a write burst cut this way may have written some of
its beats. A transfer on the master port is abandoned, since every valid and
ready of the port falls with the reset and stays low while ``rst_ni`` is
asserted.

After release the TCM initializer writes zero data with valid check bits into
every word of both TCMs (the word ``72'h0``). Its exact duration is given in
*TCM subsystem*. Nothing else is granted a TCM cycle while it runs. The
hart does not start and the slave port accepts no transfer until it has
finished. A core reset alone never repeats it.

For example, number the rising clock edges from the first one that samples
``rst_ni`` high (edge 1). The synchronized reset is released at edge 2, so
the slot counter reads 0 in the cycle that begins at edge 2 and 1 in the
cycle that begins at edge 3. Edge 3 is the initializer's own edge 1 of
*TCM subsystem*, so it finishes at edge 4098. The slave port's
``awready`` and ``arready`` are high in the cycle that begins at edge 4098
when no burst is open, and an address offered earlier is taken at that
cycle's closing edge 4099. With ``core_rst_ni`` already released, cycle 0
of the hart begins at edge 4099, in which the slot counter reads 1. With
``core_rst_ni`` already high, the hart's reset and the request block are
released at edge 5.

Core reset
~~~~~~~~~~

``core_rst_ni`` passes a two-flop synchronizer on both edges, so assertion
and release take effect at a clock edge. When the synchronized core reset is
asserted, the hart's TCM requests and bus requests are blocked at once (the
arbiters ignore them), and the hart's own reset is asserted one cycle later
from a flop. Blocking first means that a hart reset can never cut a TCM write
or a bus transfer in half. A store whose MEM cycle lies before the first
blocked cycle has written its word, and a later one has not written anything.

The block covers every other signal that the hart drives into logic that
keeps running, so nothing there changes at the edge at which the hart reset
asserts. From the first blocked cycle the hart holds no slot, ``mtcmarb``
counts as strict mode, the hart's ECC reports and capture clears are
dropped, and the synchronized interrupt lines read low to both harts. A slot that an interrupt entry holds is therefore taken in the first
blocked cycle, and a correction that the hart reports in that cycle is
neither captured nor scrubbed. At the ports, ``sleep_o``, ``dbg_halted_o``,
``dbg_reg_done_o`` and ``dbg_reg_error_o`` are low, ``dbg_reg_rdata_o`` is
zero and ``dbg_havereset_o`` is high from the first blocked cycle, and
``ecc_uncorrectable_o`` is low from the cycle after it. The lockstep unit
compares the blocked outputs of both harts, so a core reset never sets
``lockstep_error_o``.

The hart reset clears the pipeline, the fetch queue, the BTIC, the interrupt
controller and every CSR except the error captures with their syndromes and
``mslotcnt``, which live in the TCM subsystem. ``mtcmarb`` resets to
strict mode, so while the hart is in reset the slave port has every TCM cycle
except for ITCM writes, which still wait for a slot. The slot counter opens
one for every pending ITCM write as in strict mode (see *Requests that meet*),
so an ITCM write waits at most until the counter next reads 15. The following
keep running through a core reset: the TCM contents, both arbiters, the
initializer if it is still running, the scrubbers, the slot counter, the error
capture registers, the slave port and the master port. A master transfer
that is outstanding when the core reset asserts completes on the bus and its
response is dropped. A new access from the restarted hart waits until that
transfer has finished. The debug state of the hart (halt, step,
``dcsr``, ``dpc``, ``dscratch0`` and the breakpoint comparators) is reset
with it, and every hart reset sets ``dbg_havereset_o``.

Hart start
~~~~~~~~~~

When the synchronized core reset is released, the hart's reset and the request
block are released in the same cycle. The hart starts fetching from
``boot_addr_i`` in the first cycle after the initializer has finished and the
synchronized core reset has been released. This is cycle 0 of *Timing*.
``boot_addr_i`` is sampled at the clock edge that begins cycle 0 and
``hart_id_i`` at the edge that ends it, so both must be stable from the release
of ``core_rst_ni`` to the end of cycle 0. Later changes on either input have
no effect until the next hart start. ``boot_addr_i`` must be a
halfword-aligned ITCM address. Any other address, an odd one included, gives
an instruction access fault on the first instruction, with ``mtval`` the boot
address and ``mepc`` the boot address with bit 0 clear, and since ``mtvec``
is 0 after reset the hart then keeps faulting.

For example, number the rising clock edges from the first one that samples
``core_rst_ni`` high (edge 1), with the initializer long finished. The
synchronized reset is released at edge 2, the hart's reset and the request
block at edge 3, and cycle 0 begins at edge 4. Assertion takes the same path,
so the requests are blocked from edge 2 and the hart is in reset from edge 3.
When the initializer finishes later than that, cycle 0 begins at the edge
after the one at which the initializer reports that it has finished.

No port accepts a transfer while the logic behind it is in reset. The slave
port holds ``awready``, ``wready`` and ``arready`` low during ``rst_ni`` and
until the initializer has finished. The master port holds every valid and
ready low during ``rst_ni``, and starts no access while the hart's requests
are blocked. The debug register access port answers no request while the hart
is in reset.

Address map
-----------

===================  ============================  ======  ==========================================
region               addresses                     size    reached by
===================  ============================  ======  ==========================================
ITCM                 0x8000_0000 to 0x8000_FFFF    64 KiB  fetch, loads, stores, slave port
DTCM                 0x8010_0000 to 0x8010_7FFF    32 KiB  loads, stores, slave port
peripheral space     0x4000_0000 to 0x7FFF_FFFF    1 GiB   loads and stores through the AXI master
anything else                                              nothing
===================  ============================  ======  ==========================================

The decode is exact, so neither TCM has aliases. Outcomes outside the map,
and of accesses that the PMP refuses:

==========================  =========================================================
access                      outcome
==========================  =========================================================
fetch outside ITCM, or      instruction access fault (``mcause`` 1) if the instruction
refused by the PMP          reaches commit. A 32-bit instruction whose second halfword
                            lies outside ITCM or in a refused word faults with
                            ``mtval`` = ``pc + 2``.
load or store outside the   load or store access fault (``mcause`` 5 or 7,
TCMs and peripheral space   ``mtval`` the address), nothing read or written
load or store refused by    load or store access fault, no register and no memory
the PMP                     written, nothing on the bus
load or store to            a single beat on the master port when it reaches WB. A
peripheral space            SLVERR or DECERR response gives a load or store access
                            fault with ``mtval`` the address.
slave port outside the      DECERR
TCMs
==========================  =========================================================

A misaligned load or store traps as misaligned wherever it points, because
that check comes first (see the exception order in *Timing*), so a misaligned
peripheral access never reaches the bus. A load or store
to ITCM takes ITCM cycles from fetch and freezes issue as *Timing* describes,
also when the PMP refuses it. A store into ITCM is a WB redirect (see
*Timing*, section *WB redirects*), so the instructions after it are fetched
again and see what it wrote.

TCM errors
----------

Every TCM word carries a (72,64) SECDED code, given in *TCM subsystem*.
A single-bit error is corrected in the cycle the data returns, so it costs no
cycle. It is also recorded in the TCM's error capture, counted in
``mhpmcounter5`` and queued for a scrub write. A double-bit error is
uncorrectable, with these outcomes:

============================  ===============================================================
where it is read              outcome
============================  ===============================================================
fetch                         The packet is marked. An instruction from it raises an
                              instruction access fault (``mcause`` 1) only if it reaches
                              commit, with ``mtval`` = ``pc``, or ``pc + 2`` when only the
                              packet of its second halfword is bad. A packet that is fetched
                              but never executed causes nothing but the capture.
interrupt vector table entry  instruction access fault through ``mtvec``, ``mtval`` the
                              entry's address, ``mepc`` the interrupted pc (see
                              *Interrupts*)
load                          load access fault (``mcause`` 5, ``mtval`` the address), no
                              register written
store (its read)              store access fault (``mcause`` 7, ``mtval`` the address),
                              nothing written
frame read of a stacked       load access fault (``mcause`` 5, ``mtval`` the doubleword's
``mret``                      address), see *Register stacking*
slave port read or partial    SLVERR and nothing written
write
============================  ===============================================================

``ecc_uncorrectable_o`` comes from a flop and pulses in the cycle after the
fault is taken. A load or store that faults at WB in cycle ``w`` gives the
pulse in ``w+1``. A bad vector table entry faults in ``w+3`` of a take in
``w`` and gives the pulse in ``w+4``. A frame read of a stacked ``mret``
gives the pulse in the cycle after its fault. A SLVERR on the slave port and a bad
packet that is never executed give no pulse. Every error, corrected or not,
is reported to the TCM's error capture, whether or not it leads to a trap.

Interrupts
----------

The interrupt controller sits inside the hart and is reset with it. Each
source ``n`` has an enable, a pending bit, a trigger mode (level or rising
edge) and a 4-bit priority, all in the CSRs below. The controller keeps a
current level and one saved level. *Interrupt controller* gives its rules in
full, and *Timing* the cost of every step. In short:

* A level source is pending while its synchronized line is high. An edge
  source becomes pending on a rising edge and stays pending until its entry
  is taken or software clears it.
* A source requests when it is enabled, pending and its priority is above both
  ``mirqthresh`` and the current level, so priority 0 never requests. The
  highest priority wins, and ties go to the lowest source number.
  ``mip.MEIP`` shows whether a source requests, whatever the enables in
  ``mie`` and ``mstatus``.
* The request of a source whose cycle 0 is ``c`` is taken at WB in cycle
  ``c+2`` when ``mie.MEIE`` is set and either ``mstatus.MIE`` is set or the
  hart runs in U-mode, unless an ``mret`` or a write to a controller CSR
  commits in that cycle. The handler's first instruction is in EX in cycle
  ``c+10``, whatever is in flight, a divide included. Entry, ``mret``, an
  exception entry and a write to a controller CSR each hide the request for
  the two cycles after them.
* The instructions in WB in the take cycle commit, except one that carries an
  exception, which does not commit. Everything younger is flushed and a
  running divide is abandoned. ``mepc`` is the pc of the next instruction in
  program order that did not commit, ``mcause`` is 0x8000_000B, ``mtval`` 0,
  and ``mstatus`` changes as for a trap. The current level moves to the saved
  level, the source's priority becomes the current level, ``mirqid`` records
  the source, and an edge source's pending bit clears.
* The handler's address is the word at ``mirqvec`` + 4n, read from ITCM with
  bit 0 cleared. An entry outside ITCM or with an uncorrectable error gives an
  instruction access fault instead (previous section), at the same cost.
* ``mret`` copies the saved level back into the current level. An ``mret``
  that would return with interrupts enabled (MPIE set, or MPP is U) while
  ``mie.MEIE`` is set chains straight into the handler of a source that is
  above both the saved level and the threshold, without returning. ``mepc``
  and the saved level stay.
* An exception entry copies the current level into the saved level and keeps
  the current level. There is one saved level, so a handler that lets a higher
  priority preempt it, or that raises exceptions, saves and restores
  ``mirqlevel`` with ``mepc`` and ``mstatus``.
* ``wfi`` waits in WB, with ``sleep_o`` high, until some enabled source is
  pending, whatever its priority, the threshold, the levels, ``mie`` and
  ``mstatus``.
  It then commits, in cycle ``c+2`` for a source whose cycle 0 is ``c``. If
  the interrupt can be taken it is taken in that cycle, and otherwise the hart
  goes on at the next instruction. ``wfi`` is illegal in U-mode.
* With ``mstack.EN`` set an entry also saves a frame of the interrupted
  code's registers to DTCM, and an ``mret`` with a frame reads it back (see
  *Register stacking*).

Register stacking
-----------------

With stacking enabled, an interrupt entry saves the interrupted code's
caller-saved registers, ``mepc``, a status word and ``fcsr`` to a frame in
DTCM while it fetches the handler, and the handler's ``mret`` reads them
back. A handler can then be a plain C function behind a call and an
``mret``, and a nested handler needs no software save of ``mepc``,
``mstatus`` or ``mirqlevel``. For example, this is the whole handler of a
source whose work is done by the C function ``uart_isr``::

    irq_uart:   call  uart_isr
                mret

Stacking is off after the hart reset, and with it off the hart behaves as
the rest of this page and *Timing* describe, cycle for cycle.

The stacking CSR
~~~~~~~~~~~~~~~~

``mstack`` (0x7C9) is a machine CSR, reset to 0 by the hart reset. Software
may write all three fields, the debug register access port reaches it like
any CSR, and a write refetches as for every custom CSR. Bits 31:3 read 0 and
ignore writes.

===  ======  ==============================================================
bit  field   meaning
===  ======  ==============================================================
0    EN      an interrupt entry stacks
1    FRAME   the trap being handled has a frame
2    PFRAME  previous frame bit, which keeps FRAME the way MPIE keeps MIE
===  ======  ==============================================================

An interrupt entry stacks when EN is set in its take cycle. A tail chain is
not an entry and never stacks. The frame bits change as follows.

================================================  ===============================
event                                             FRAME, PFRAME afterwards
================================================  ===============================
an interrupt entry that stacks                    1, 0
every other trap (each exception, and an          0, the old FRAME
interrupt entry with EN clear)
``mret`` with FRAME set, whatever EN says         both from the frame's status
                                                  word (the ``mret`` unstacks)
``mret`` with FRAME clear                         the old PFRAME, PFRAME unchanged
tail chain, from a stacked or a plain ``mret``    unchanged
debug entry and resume                            unchanged
================================================  ===============================

PFRAME is there for a handler that traps. When a stacked handler runs
``ecall``, the exception moves FRAME into PFRAME, the exception handler's
plain ``mret`` moves it back, and the interrupt handler's own ``mret`` still
finds FRAME set and pops its frame. An interrupt taken with EN clear inside
a stacked handler works the same way. A second trap that does not stack,
taken inside the first, overwrites PFRAME, so its handler saves ``mstack``
together with ``mepc`` and ``mstatus``, as for any nested trap.

While EN is set, an ``mret`` with FRAME clear never tail-chains. It returns,
and a source that still requests is then taken as a new entry, which
stacks. A chained handler would otherwise run without a frame and overwrite
the caller-saved registers of the code it returns to. With EN clear, tail
chains follow *Interrupts* unchanged.

The frame
~~~~~~~~~

The frame is 80 bytes, ten doublewords DW0 to DW9 upwards from its base,
which becomes the new ``x2``. DW k lies at base + 8k, little-endian, with its
low word at the lower address. Each doubleword is one whole DTCM word (64
data bits and their 8 check bits), written and read whole.

==  ======  ======================================  ==============================
DW  offset  low word (base + 8k)                    high word (base + 8k + 4)
==  ======  ======================================  ==============================
0   0       ``mepc`` as the entry wrote it          status word
1   8       ``ra`` (``x1``)                         ``t0`` (``x5``)
2   16      ``t1`` (``x6``)                         ``t2`` (``x7``)
3   24      ``a0`` (``x10``)                        ``a1`` (``x11``)
4   32      ``a2`` (``x12``)                        ``a3`` (``x13``)
5   40      ``a4`` (``x14``)                        ``a5`` (``x15``)
6   48      ``a6`` (``x16``)                        ``a7`` (``x17``)
7   56      ``t3`` (``x28``)                        ``t4`` (``x29``)
8   64      ``t5`` (``x30``)                        ``t6`` (``x31``)
9   72      ``fcsr`` in bits 7:0, bits 31:8 zero    zero
==  ======  ======================================  ==============================

The registers are those of the interrupted code, as the instructions that
commit in the take cycle leave them. The status word holds what an ``mret``
needs to return exactly, nested returns included. The entry writes the
fields below and zero in every other bit, and the ``mret`` ignores the other
bits. A value *before the entry* includes a CSR write that commits in the
take cycle, because that write is applied first.

=====  ======  ===============================================  =======================
bits   field   written by the entry                             restored by ``mret``
=====  ======  ===============================================  =======================
7      MPIE    ``mstatus.MPIE`` as the entry leaves it, which   ``mstatus.MIE``
               is the interrupted code's MIE
12:11  MPP     ``mstatus.MPP`` as the entry leaves it, which    the privilege
               is the interrupted privilege
19:16  LEVEL   the saved level as the entry leaves it, which    the current level
               is the interrupted code's current level
23:20  SAVED   the saved level before the entry                 the saved level
24     FRAME   ``mstack.FRAME`` before the entry                ``mstack.FRAME``
25     PFRAME  ``mstack.PFRAME`` before the entry               ``mstack.PFRAME``
27     PMPIE   ``mstatus.MPIE`` before the entry                ``mstatus.MPIE``
29:28  PMPP    ``mstatus.MPP`` before the entry                 ``mstatus.MPP``
=====  ======  ===============================================  =======================

SAVED, PMPIE and PMPP matter when one stacked handler preempts another. The
inner handler's ``mret`` then gives the outer handler back its own
``mstatus``, ``mirqlevel`` and ``mstack``, so the outer handler's ``mret``,
and its tail-chain decision, work on the outer handler's state. Software
that writes a frame itself (for a new task, say) keeps MPP and PMPP at 00
or 11. A field holding 01 or 10 is taken as U, and bit 0 of the frame's
``mepc`` is ignored, as it is in the CSR.

Stack pointer
~~~~~~~~~~~~~

The frame goes below the stack pointer of machine mode. An entry from
M-mode uses ``x2`` as it is. An entry from U-mode first exchanges ``x2``
with ``mscratch``, which holds the machine stack pointer while user code
runs, so the frame goes below the old ``mscratch`` and ``mscratch`` keeps
the user's ``x2``. Calling that stack pointer ``sp0``, the frame's base is
``sp0 - 80`` and ``x2`` becomes the base.

The base is good when ``sp0`` is 16-byte aligned and the whole frame, base to
base + 79, lies in DTCM. Each frame write is also checked by the PMP as a
machine-mode store (``mstatus.MPRV`` does not apply), so only a locked entry
can refuse it. Both words of the doubleword must be allowed. ``x2`` and
``mscratch`` change only when the base is good and all ten writes were
allowed. An entry whose frame fails leaves both as they were before it, and
takes the fault given under *Stacking errors* below.

For example, with ``x2`` = 0x8010_7F00 in M-mode the frame fills
0x8010_7EB0 to 0x8010_7EFF, ``mepc`` lands at 0x8010_7EB0 and ``a0`` at
0x8010_7EC8, and the handler starts with ``x2`` = 0x8010_7EB0. From U-mode
with ``x2`` = 0x8010_2000 and ``mscratch`` = 0x8010_7F00, the frame is the
same and ``mscratch`` becomes 0x8010_2000.

Stacked mret
~~~~~~~~~~~~

An ``mret`` with FRAME set reads the frame at the ``x2`` it finds, which need
not be the frame its entry wrote. A handler that moves ``x2`` to another
task's frame therefore returns into that task. The ``mret`` holds WB while it
reads DW0 to DW9 in order, each read checked by the PMP as a machine-mode load
of both words, and writes ``ra``, ``t0`` to ``t6`` and ``a0`` to ``a7`` as
their doublewords arrive. When the last doubleword is in, the ``mret`` commits
and sets, all in its commit cycle:

* ``mepc`` to the frame's ``mepc``, and the status word's fields as its
  table gives. ``mstatus.MPRV`` is cleared when the new privilege is U, and
  the controller's tree is emptied as at every ``mret``.
* ``fcsr`` to bits 7:0 of DW9.
* ``x2`` to ``x2 + 80``, and then, when the frame's MPP is U, ``x2`` and
  ``mscratch`` are exchanged, so user code gets its own ``x2`` back and
  ``mscratch`` holds the machine stack pointer again.

No CSR changes before the commit. The hart goes on at the frame's ``mepc``.
The return stream is fetched, checked by the PMP and looked up in the BTIC
with the frame's MPP as its privilege from the moment the frame's ``mepc``
arrives, never with the handler's M-mode. A return into code that the PMP
denies to U-mode execute thus faults as that code would in U-mode.

A stacked ``mret`` tail-chains under the condition of *Interrupts*, decided
on the CSRs as they stand, which the reads do not change. It does so in its
first WB cycle, before anything is read, and in any later cycle of its
reads. A chain reads and writes nothing more, leaves ``x2``, ``mscratch``,
FRAME and the frame in memory as they were, and changes the CSRs only as
any chain does. Registers restored before the chain stay restored. They are
caller-saved, so the chained handler may overwrite them, and its own
``mret`` reads the whole frame again.

Stacking errors
~~~~~~~~~~~~~~~

An entry's frame can fail on its base or on a refused write, and a stacked
``mret`` on its base, a refused read or an uncorrectable error in a read.
A bad vector table entry during a stacked entry ends the frame as well. Each
case ends in an exception through ``mtvec``:

.. list-table::
   :header-rows: 1
   :widths: 28 8 18 14 16 16

   * - case
     - ``mcause``
     - ``mtval``
     - ``mepc``
     - ``x2``, ``mscratch``
     - FRAME, PFRAME
   * - entry, bad base (misaligned ``sp0`` or frame outside DTCM)
     - 7
     - the base
     - the interrupted pc
     - as before the entry
     - 0, FRAME before the entry
   * - entry, a frame write refused by the PMP
     - 7
     - address of the refused doubleword
     - the interrupted pc
     - as before the entry
     - 0, FRAME before the entry
   * - entry, vector table entry with an uncorrectable error or outside
       ITCM
     - 1
     - the vector table entry's address
     - the interrupted pc
     - as before the entry
     - 0, FRAME before the entry
   * - ``mret``, bad base (misaligned ``x2`` or frame outside DTCM)
     - 5
     - ``x2``
     - the ``mret``'s pc
     - unchanged
     - 0, 1
   * - ``mret``, DW k refused by the PMP or with an uncorrectable error
     - 5
     - base + 8k
     - the ``mret``'s pc
     - unchanged
     - 0, 1

A bad vector table entry found after a bad base or a refused write does
not end the matter. Its instruction access fault is taken as the table says,
and the frame's store access fault follows it after the frame check cycle,
replacing ``mcause`` and ``mtval`` (the uncorrectable error has been
captured and has pulsed ``ecc_uncorrectable_o`` by then). *Timing* gives
the cycles.

A failed entry keeps what its take did to ``mstatus``, the level, ``mirqid``
and the pending bit, as a bad vector table entry always has. Nothing is
written for a bad base. A refused write is not made and no write follows it,
and a bad vector table entry stops the frame after DW2. The doublewords
written before the failure stay in DTCM, in the free space below the machine
stack pointer. The fault handler's plain ``mret`` then puts FRAME back as it
was before the entry and returns to the interrupted code with ``x2`` and
``mscratch`` intact.

A failed stacked ``mret`` is an exception like any other for ``mstatus``
and the level. The registers of the doublewords before the failing one stay
restored, and no later one is written. Its handler's plain ``mret`` sets
FRAME again from PFRAME and returns to the stacked ``mret``, which then
reads the whole frame again. An uncorrectable error also pulses
``ecc_uncorrectable_o``, as a load's does. A corrected error in a frame
read costs nothing and is captured, counted in ``mhpmcounter5`` and
scrubbed, as for a load. Frame writes are whole words and read nothing, so
they meet no ECC error.

CSRs
----

Access rules
~~~~~~~~~~~~

A CSR instruction is illegal (illegal-instruction exception, ``mtval`` the
instruction bits) when any of these holds:

* the CSR is not implemented;
* the current privilege is below the CSR's privilege (address bits 9:8);
* the instruction writes a read-only CSR (address bits 11:10 equal to 11);
* it reads a user counter shadow from U-mode while the matching
  ``mcounteren`` bit is clear.

An instruction writes its CSR when it is ``csrrw`` or ``csrrwi``, or a set or
clear form whose ``rs1`` or immediate field is not zero. Reads have no side
effects. A write of an unsupported value to a WARL field keeps the field's old
value. Bits that the tables below do not name read 0 and ignore writes. Every
CSR is reset by the hart reset unless the table says otherwise. When a CSR
write needs a refetch, and what that costs, is given in *Timing*, section
*WB redirects*.

Machine CSRs
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 56 12

   * - CSR
     - number
     - fields and behaviour
     - reset
   * - ``mstatus``
     - 0x300
     - MIE bit 3, MPIE bit 7, MPP bits 12:11, MPRV bit 17. MPP is WARL and
       holds 00 or 11, so a write of 01 or 10 keeps the old MPP.
     - MPP = 11, others 0
   * - ``mstatush``
     - 0x310
     - reads 0, writes ignored
     - 0
   * - ``misa``
     - 0x301
     - reads 0x4010_1104 (RV32, I, M, C, U), writes ignored
     - fixed
   * - ``mie``
     - 0x304
     - MEIE bit 11
     - 0
   * - ``mip``
     - 0x344
     - MEIP bit 11, read only: high while the interrupt controller requests
       (a source above the threshold and the current level), whatever
       ``mie`` and ``mstatus`` say. Writes are legal and ignored.
     - 0
   * - ``mtvec``
     - 0x305
     - BASE bits 31:2. MODE bits 1:0 read 0, so only direct mode exists.
     - 0
   * - ``mcounteren``
     - 0x306
     - CY bit 0, IR bit 2, HPM3 to HPM6 bits 3 to 6
     - 0
   * - ``mcountinhibit``
     - 0x320
     - CY bit 0, IR bit 2, HPM3 to HPM6 bits 3 to 6. A set bit stops that
       counter. A write in WB cycle ``w`` takes effect from ``w+1``.
     - 0
   * - ``mhpmevent3`` to ``mhpmevent6``
     - 0x323 to 0x326
     - read 1, 2, 3 and 4 (the event numbers), writes ignored
     - fixed
   * - ``mhpmevent7`` to ``mhpmevent31``
     - 0x327 to 0x33F
     - read 0, writes ignored
     - fixed
   * - ``mscratch``
     - 0x340
     - 32 bits
     - 0
   * - ``mepc``
     - 0x341
     - bits 31:1, bit 0 reads 0
     - 0
   * - ``mcause``
     - 0x342
     - interrupt bit 31 and code bits 4:0
     - 0
   * - ``mtval``
     - 0x343
     - 32 bits
     - 0
   * - ``pmpcfg0`` to ``pmpcfg3``
     - 0x3A0 to 0x3A3
     - four 8-bit entries each (entry ``4k+i`` in bits ``8i+7:8i`` of
       ``pmpcfgk``), see below
     - 0
   * - ``pmpaddr0`` to ``pmpaddr15``
     - 0x3B0 to 0x3BF
     - address bits 33:2 of the region. Bits 31:30 read 0 because the address
       space is 32 bits.
     - 0
   * - ``mvendorid``, ``marchid``
     - 0xF11, 0xF12
     - read 0
     - fixed
   * - ``mimpid``
     - 0xF13
     - reads 1
     - fixed
   * - ``mhartid``
     - 0xF14
     - ``hart_id_i`` as sampled at hart start
     -
   * - ``mconfigptr``
     - 0xF15
     - reads 0
     - fixed

PMP
~~~

A PMP entry has R in bit 0, W in bit 1, X in bit 2, A in bits 4:3 (OFF, TOR,
NA4, NAPOT) and L in bit 7. Bits 6:5 read 0. A write of W = 1 with R = 0 is
stored as W = 0. A locked entry (L = 1) ignores writes to its configuration
and to its ``pmpaddr``, and a locked TOR entry also locks the ``pmpaddr``
below it. Only the hart reset clears a lock.

The grain is 4 bytes. The lowest-numbered entry whose region holds the
accessed word decides, with X for a fetch, R for a load and W for a store. In
M-mode an access is allowed unless the deciding entry is locked and lacks the
permission, and in U-mode it is allowed only when a deciding entry exists and
has the permission. With every entry OFF, M-mode runs freely and U-mode
reaches nothing. Loads and stores use the data privilege (see *Traps and
privilege*), and fetch the current privilege. *PMP check* gives the region
arithmetic of every mode.

Every check uses the settings and privilege of the cycle in which it is made,
and none adds a cycle. Fetch checks both 32-bit words of every packet in IF2,
and the packets of a BTIC hit word by word in the cycle after the lookup, so
a hit never bypasses the check. Loads and stores are checked in MEM. A denied
access faults when its instruction reaches commit, as the address map section
gives. Because every write to a ``pmpcfg`` or ``pmpaddr`` register refetches,
no instruction that was checked under the old settings runs after it.

Counters
~~~~~~~~

Every counter is 64 bits wide, read and written as two 32-bit halves. How a
read or write in a given WB cycle relates to the count is given in *Timing*,
section *CSR instructions*.

==========================  ==============  =========================================================
counter                     low, high       counts
==========================  ==============  =========================================================
``mcycle``                  0xB00, 0xB80    every cycle, frozen cycles included. It is 0 in cycle 0.
``minstret``                0xB02, 0xB82    retired instructions, 0 to 2 a cycle. The instruction
                                            that writes ``minstret`` is not counted.
``mhpmcounter3``            0xB03, 0xB83    committed predicted-taken transfers that missed the
                                            BTIC, as *Timing* defines hits and misses. A
                                            mispredicted branch is never counted.
``mhpmcounter4``            0xB04, 0xB84    committed mispredicted branches and ``jalr``
                                            (EX redirects)
``mhpmcounter5``            0xB05, 0xB85    corrected TCM errors, at most one per TCM a cycle.
                                            Errors in packets that fetch reads but never executes
                                            are counted too.
``mhpmcounter6``            0xB06, 0xB86    slot cycles in which the slave port was granted ITCM
                                            or DTCM, once a cycle. An unused slot is not counted.
``mhpmcounter7`` to ``31``  0xB07 to 0xB1F  read 0, writes ignored
                            0xB87 to 0xB9F
==========================  ==============  =========================================================

Every counter is reset to 0 by the hart reset and stops while its bit in
``mcountinhibit`` is set. ``mhpmcounter5`` and ``mhpmcounter6`` also count in
frozen cycles. The user shadows ``cycle``, ``instret`` and ``hpmcounter3`` to
``hpmcounter6`` (0xC00, 0xC02, 0xC03 to 0xC06, and 0xC80 upwards for the high
halves) are read only. From U-mode they are legal only when the matching bit
of ``mcounteren`` is set. ``hpmcounter7`` to ``hpmcounter31`` and their high
halves read 0 in M-mode and are illegal from U-mode. ``time`` and ``timeh``
(0xC01, 0xC81) are not implemented.

Custom CSRs
~~~~~~~~~~~

Every write to a CSR from 0x7C0 to 0x7FF or from 0xBC0 to 0xBFF refetches.

.. list-table::
   :header-rows: 1
   :widths: 14 8 58 20

   * - CSR
     - number
     - fields and behaviour
     - reset
   * - ``mbticsel``
     - 0x7C0
     - BTIC entry index in bits 3:0 (bits 1:0 with four entries), selecting
       the entry that ``mbtictag`` reads and writes
     - 0
   * - ``mbtictag``
     - 0x7C1
     - A write sets the selected entry's tag (the halfword target address in
       bits 31:1) and its lock bit (bit 0), and clears its valid bit. A read
       returns tag bits 31:2 in bits 31:2, the valid bit in bit 1 and the lock
       bit in bit 0, so tag bit 1 does not read back. A read shows the entry
       as the committed program left it.
     - every entry invalid and unlocked, tags 0
   * - ``mtcmarb``
     - 0x7C8
     - bit 0: slot mode (1) or strict core priority (0)
     - 0
   * - ``mstack``
     - 0x7C9
     - register stacking: EN bit 0, FRAME bit 1, PFRAME bit 2 (see
       *Register stacking*)
     - 0
   * - ``mitcmerr``
     - 0x7D0
     - ITCM error capture. Valid bit 31, uncorrectable bit 30, overflow bit
       29, word address bits 12:0 (byte offset in the TCM divided by 8). Any
       write clears the capture.
     - 0, cleared by ``rst_ni`` only
   * - ``mitcmsyn``
     - 0x7D1
     - syndrome of the ITCM capture in bits 7:0, writes ignored
     - 0, cleared by ``rst_ni`` only
   * - ``mdtcmerr``
     - 0x7D2
     - DTCM error capture, same fields as ``mitcmerr`` (word address bits
       11:0, bit 12 reads 0)
     - 0, cleared by ``rst_ni`` only
   * - ``mdtcmsyn``
     - 0x7D3
     - syndrome of the DTCM capture in bits 7:0, writes ignored
     - 0, cleared by ``rst_ni`` only
   * - ``mslotcnt``
     - 0xFC0
     - read only, the slot counter in bits 3:0 in the WB cycle of the read
     - counts from 0 after ``rst_ni``

The error captures and the slot counter live in the TCM subsystem, which is
why a core reset leaves them alone. The capture records the first error
reported after a clear (corrected or uncorrectable, from any requester), and
any later one sets the overflow bit. The capture rules, the syndrome and the
order among simultaneous reports are given in *TCM subsystem*. Note
that fetch reports errors in packets it reads ahead, so a capture can name a
word that was never executed.

The slot counter runs freely from 0 after ``rst_ni``, one step a cycle, and
wraps after 15. A cycle in which it reads 15 is a slot in slot mode, and in
strict mode while the slave port holds an ITCM write. A slot belongs to the
slave port on both TCMs, whether the port uses it or not, and the whole hart
holds its state in it. Nothing issues, moves down the pipeline or commits, but
``mcycle`` still counts, so every later event of the hart comes one cycle
later. The release rule of *Timing* does not count a slot cycle as an
unfrozen cycle. A slot that falls inside an interrupt entry, a tail chain, a
stacked entry or a stacked ``mret`` is held off and owed, while the count
runs on, and owed slots are taken one a cycle once no entry holds them
(*Timing*, section *Owed slots*). A write to ``mtcmarb`` in WB cycle ``w`` changes the mode from
cycle ``w+1`` on.

Interrupt controller CSRs
~~~~~~~~~~~~~~~~~~~~~~~~~

The controller's CSRs are machine CSRs, reset to 0 by the hart reset. Bits of
sources beyond ``NUM_IRQ`` read 0 and ignore writes. The other numbers from
0xBC0 to 0xBDF are not implemented, so an access to them is illegal.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - CSR
     - number
     - fields and behaviour
   * - ``mirqen0``, ``mirqen1``
     - 0xBC0, 0xBC1
     - enables, bit ``i`` for source ``i`` and for source ``32 + i``
   * - ``mirqpend0``, ``mirqpend1``
     - 0xBC2, 0xBC3
     - pending bits as the request logic sees them in the same cycle. For a
       level source that is the synchronized line, and writes leave it alone.
       For an edge source a written 1 clears the bit, so ``csrw`` with a mask
       is the form to use. A set form would write back every bit that is set
       and clear them all.
   * - ``mirqtrig0``, ``mirqtrig1``
     - 0xBC4, 0xBC5
     - trigger, 0 for level and 1 for rising edge, from the next cycle on. An
       edge pending bit is held at 0 while its source is level-triggered.
   * - ``mirqthresh``
     - 0xBC6
     - threshold in bits 3:0
   * - ``mirqlevel``
     - 0xBC7
     - current level in bits 3:0, saved level in bits 7:4, both writable
   * - ``mirqvec``
     - 0xBC8
     - vector table base in bits 31:2, bits 1:0 read 0. The entry of source
       ``n`` is the word at base + 4n, which must lie in ITCM.
   * - ``mirqid``
     - 0xBC9
     - bits 5:0 the source of the last entry or chain. Writes are legal and
       ignored.
   * - ``mirqprio0`` to ``mirqprio7``
     - 0xBD0 to 0xBD7
     - eight 4-bit priorities each, source 8k+j in bits 4j+3:4j of
       ``mirqpriok``

Debug CSRs
~~~~~~~~~~

``dcsr``, ``dpc`` and ``dscratch0`` exist only while the hart is halted, so
an instruction that reaches them is an illegal instruction. The breakpoint
comparators are machine CSRs, and a write to them is a refetching CSR write.
*Debug* gives the fields. ``tselect`` is not implemented.

================================  ==============  ===================================================
CSR                               number          fields
================================  ==============  ===================================================
``dcsr``, ``dpc``, ``dscratch0``  0x7B0 to 0x7B2  debug state, reached in debug mode
``mbpaddr0`` to ``mbpaddr3``      0x7E0 to 0x7E3  bits 31:1 a halfword address, bit 0 reads 0
``mbpctrl``                       0x7E4           bits 3:0 enable of comparators 3 to 0, bits 7:4
                                                  their action (0 breakpoint exception with
                                                  ``mtval`` = pc, 1 debug mode with cause 2)
================================  ==============  ===================================================

Traps and privilege
~~~~~~~~~~~~~~~~~~~

On an exception the hart sets ``mepc`` to the pc of the trapping instruction,
``mcause`` to the cause and ``mtval`` as in the exception table of *Timing*.
It copies MIE into MPIE, clears MIE, saves the current privilege in MPP,
enters M-mode and continues at the ``mtvec`` base. An interrupt entry does the
same with the ``mepc``, ``mcause`` and ``mtval`` given under *Interrupts*, and
continues at its handler.

``mret`` sets the privilege to MPP, MIE to MPIE, MPIE to 1 and MPP to U (00).
It also clears MPRV when the new privilege is U. Execution continues at
``mepc``, unless the ``mret`` chains into an interrupt handler. ``mret`` is
illegal in U-mode. With ``mstack.FRAME`` set it takes these values from its
frame instead, and every trap updates the frame bits (see *Register
stacking*).

Loads and stores use MPP as their privilege when MPRV is set and the hart is
in M-mode, and the current privilege otherwise. This data privilege is what
the PMP checks them with. ``ecall`` raises cause 8 from U-mode and 11 from
M-mode. ``ebreak`` raises cause 3 with ``mtval`` = pc, unless ``dcsr.ebreakm``
(in M-mode) or ``dcsr.ebreaku`` (in U-mode) sends it to debug mode. ``wfi`` is
illegal in U-mode, and in M-mode it waits as *Interrupts* describes.

Bus ports
---------

Master port
~~~~~~~~~~~

The master port carries loads and stores to peripheral space. An access goes
out in the first cycle in which its instruction is in WB, a slot cycle
included, unless an older instruction of its pair traps, so it is never
speculative. The PMP has checked it in MEM, and a refused access never reaches
the bus. There is at most one access outstanding. Every access is a single
beat (``len`` 0, burst INCR) of the load or store's size, with the fields the
port table gives. AW and W are presented in the same cycle, and each valid is
held with a stable payload until its own handshake. For example, a ``sh`` to
0x4000_0006 drives ``wdata[31:16]`` with ``wstrb`` 4'b1100.

``bready`` is high from the cycle after the later of the AW and W handshakes
until the B handshake, so a store whose AW is accepted before its W keeps
``bready`` low until the cycle after the W handshake. ``rready`` is high from
the cycle after the AR handshake until the R handshake. Outside these cycles
both are low, so a B or R response that comes while no access of its
direction is outstanding is not accepted and causes no error.

The response is taken in cycle ``r`` and registered in the port, so the bus
inputs reach no pipeline logic in that cycle. From the cycle ``w`` the access
reaches WB to ``r`` the whole hart is frozen, so no younger load or store can
write a TCM before the access is known to have succeeded, and the access
commits in ``r+1``. OKAY and EXOKAY count as success. SLVERR or DECERR raise
a precise load or store access fault in ``r+1`` with ``mtval`` the address,
and a load that faults writes no register. A registered response that meets
a slot cycle waits in the port for the next unfrozen cycle. *Timing*, section
*Peripheral accesses*, gives the cost.

Slave port
~~~~~~~~~~

The slave port reaches both TCMs at their map addresses and answers DECERR
elsewhere. It takes INCR, WRAP and FIXED bursts of up to 256 beats of up to 8
bytes, with one read burst and one write burst open at a time. Order between
the read and the write channel is free, and each channel completes its bursts
in order. A beat with every strobe set is written directly, and a partial beat
is a read-modify-write that needs at most two slots. A double error on a read
beat or on the read of a partial write gives SLVERR and nothing is written.
A WRAP burst that AXI does not allow is served all the same, with every beat
answered as its address decides. One whose length is not 2, 4, 8 or 16 beats
runs as INCR. One whose address is not aligned to its size reaches the same
words as the burst from the address aligned down, and each beat writes the
lanes its strobes select.
Writes into ITCM are made only in slots, in both arbiter modes, and each one
flushes the BTIC and makes the hart refetch (rule 5 below). *AXI4 slave port*
gives the exact burst, response and reset behaviour.

Debug register access
~~~~~~~~~~~~~~~~~~~~~

The debug module raises ``dbg_reg_req_i`` with the write flag, register number
and data, and holds them until ``dbg_reg_done_o`` pulses. The request is
captured in its first cycle ``a``, the access is made in ``a+1`` and
``dbg_reg_done_o`` is high for the single cycle ``a+2``, with the read data
and the error flag beside it. Each frozen cycle delays it by one. The request
must be low in the cycle after ``done``, or it starts a new access.

Register numbers follow the RISC-V debug specification: 0x0000 to 0x0FFF are
the CSRs, under the CSR file's rules in M-mode, and 0x1000 to 0x101F are
``x0`` to ``x31``. An access finishes with ``dbg_reg_error_o`` while the hart
is not halted, for a register that does not exist, or when the CSR file finds
it illegal (a write to a read-only CSR, say). A failed access changes nothing
and reads 0. After a write that succeeds, ``dbg_reg_rdata_o`` carries the
register's old value. A write has the effect of the matching ``csrrw`` without
its refetch, because the resume refetches anyway.

The port is reset with the hart. An access whose ``done`` has not come when
the request block rises is dropped, and ``done`` never pulses for it. With
the edges numbered from the first one that samples ``core_rst_ni`` low (edge
1), the requests are blocked from edge 2, so an access is dropped when its
``done`` cycle would begin at edge 2 or later. A dropped write may still have
changed a general-purpose register. After the release the port
takes a request again in the cycle that begins at edge 3, numbered now from
the first edge that samples ``core_rst_ni`` high. A request held high through
the reset is therefore made in cycle 0 and answered in cycle 1, when the
initializer has finished, and it fails, because the hart is not yet halted in
cycle 0.

Debug
-----

The hart implements the core side of the RISC-V debug specification, without
a program buffer, so a halted hart executes nothing. *Debug* gives the full
rules. The ones seen at the ports are these:

* ``dbg_halt_req_i`` raised in cycle ``c`` halts the hart at WB in ``c+1``,
  and ``dbg_halted_o`` is high from ``c+2``. The halt cycle works like an
  interrupt take: the instructions in WB commit unless one carries an
  exception, which then neither commits nor traps, everything younger is
  flushed and a running divide is abandoned. ``dpc`` gets the pc of the next
  instruction that did not commit, ``dcsr.cause`` 3 and ``dcsr.prv`` the
  privilege, and the hart runs in M-mode. ``mepc``, ``mcause`` and
  ``mstatus`` stay.
* A halt is held back by a slot cycle, by the cycle in which a slave write
  into ITCM refetches, by an ``mret`` in WB, a stacked ``mret`` through all
  its reads included, by an interrupt entry or tail chain up to the handler's
  issue, and by a stacked entry until its frame is checked, and taken in the
  first cycle after them. A halt request wins over an interrupt, which stays
  pending until after the resume.
* While halted nothing issues and no interrupt is taken. The counters run on,
  and ``minstret`` stands still because nothing retires.
* ``dbg_resume_req_i`` seen in cycle ``q`` while the hart is halted and no
  register access runs gives the resume in the next unfrozen cycle ``r``,
  normally ``q+1``. An access no longer runs in its ``done`` cycle. The
  privilege becomes ``dcsr.prv`` and the hart goes on at ``dpc`` with a WB
  redirect anchored at ``r`` (K = 3), so the first instruction issues in
  ``r+4`` without frozen cycles.
* A resume request counts from the halt cycle on, whatever made the hart
  halt. One seen in the halt cycle itself (``c+1`` for a halt request raised
  in ``c``) gives the resume in the next unfrozen cycle, normally ``c+2``,
  the first cycle with ``dbg_halted_o`` high. One seen only before the halt
  cycle is ignored.
* With ``dcsr.step`` set, a resume lets one instruction issue, alone and with
  interrupts disabled. When it leaves WB in cycle ``w``, by committing or
  trapping, the hart halts in ``w+1`` with ``dcsr.cause`` 4. An instruction
  that a slave write's refetch drops issues again, and the step ends when it
  leaves WB. A ``wfi`` in a step retires at once.
* ``ebreak`` with the matching ``ebreakm`` or ``ebreaku`` set, and a
  breakpoint comparator whose action is debug mode, halt at WB with cause 1
  or 2 and ``dpc`` at the instruction, which does not commit. A comparator
  matches the address of an instruction's first halfword as it would issue,
  the lowest-numbered matching comparator decides the action, and the match
  comes ahead of an instruction access fault. The matched instruction issues
  alone, and with action 0 it raises the breakpoint exception (``mcause`` 3,
  ``mtval`` its pc).
* When two causes meet, the instruction's own (1 or 2) is recorded ahead of
  a halt request, and a halt request ahead of a step.
* ``dbg_havereset_o`` is set by every hart reset and cleared in the cycle
  after ``dbg_ackhavereset_i`` is seen high.
* The debug state is reset with the hart. A halt request held high through
  the release of ``core_rst_ni`` halts the hart in cycle 0 (or the first
  unfrozen cycle after it), before any instruction issues. ``dpc`` is then
  ``boot_addr_i`` with bit 0 clear, ``dcsr.cause`` 3 and ``dcsr.prv`` M, and ``dbg_halted_o``
  is high from the next cycle.

Floating point
--------------

The hart implements Zfinx, the single-precision F instructions on the integer
registers. A float operand is the 32-bit pattern of an integer register (so
``x0`` reads as +0.0) and a float result is written to ``rd`` like any other
result. There is no float register file, no float load or store and no move
between register files. Arithmetic is IEEE 754 binary32 in hardware, with no
trap and no software assist.

Instructions
~~~~~~~~~~~~

Every instruction below uses ``fmt`` 00 (single) in bits 26:25. OP-FP is
opcode 1010011, and the four fused multiply-adds have opcodes of their own
with ``rs3`` in bits 31:27.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - instruction
     - encoding
     - result
   * - ``fadd.s``, ``fsub.s``, ``fmul.s``, ``fdiv.s``
     - OP-FP, funct7 0000000, 0000100, 0001000, 0001100, ``rm`` in funct3
     - ``rs1 + rs2``, ``rs1 - rs2``, ``rs1 * rs2``, ``rs1 / rs2``
   * - ``fsqrt.s``
     - OP-FP, funct7 0101100, ``rs2`` 0, ``rm``
     - square root of ``rs1``
   * - ``fsgnj.s``, ``fsgnjn.s``, ``fsgnjx.s``
     - OP-FP, funct7 0010000, funct3 000, 001, 010
     - ``rs1`` with the sign of ``rs2``, its complement, or the XOR of both
       signs
   * - ``fmin.s``, ``fmax.s``
     - OP-FP, funct7 0010100, funct3 000, 001
     - the smaller or larger operand
   * - ``fle.s``, ``flt.s``, ``feq.s``
     - OP-FP, funct7 1010000, funct3 000, 001, 010
     - 1 or 0
   * - ``fclass.s``
     - OP-FP, funct7 1110000, funct3 001, ``rs2`` 0
     - a 10-bit mask with one bit set
   * - ``fcvt.w.s``, ``fcvt.wu.s``
     - OP-FP, funct7 1100000, ``rs2`` 0, 1, ``rm``
     - ``rs1`` rounded to a signed or unsigned 32-bit integer
   * - ``fcvt.s.w``, ``fcvt.s.wu``
     - OP-FP, funct7 1101000, ``rs2`` 0, 1, ``rm``
     - ``rs1`` as a signed or unsigned integer, rounded to single
   * - ``fmadd.s``, ``fmsub.s``, ``fnmsub.s``, ``fnmadd.s``
     - opcodes 1000011, 1000111, 1001011, 1001111, ``rm``
     - ``rs1*rs2 + rs3``, ``rs1*rs2 - rs3``, ``-(rs1*rs2) + rs3``,
       ``-(rs1*rs2) - rs3``, rounded once

The ``rm`` field selects the rounding mode: 000 to nearest with ties to even
(RNE), 001 toward zero (RTZ), 010 down (RDN), 011 up (RUP), 100 to nearest
with ties away from zero (RMM), and 111 the mode in ``frm`` (dynamic).

These encodings are illegal instructions (``mcause`` 2, ``mtval`` the
instruction bits, 16-bit forms zero-extended):

* every encoding with opcode LOAD-FP (0000111) or STORE-FP (0100111), which
  holds ``flw`` and ``fsw``;
* ``fmv.x.w`` (funct7 1110000, funct3 000, ``rs2`` 0) and ``fmv.w.x``
  (funct7 1111000, funct3 000, ``rs2`` 0), which Zfinx removes;
* the compressed float loads and stores ``c.flw``, ``c.fsw``, ``c.flwsp``,
  ``c.fswsp`` (funct3 011 and 111 of quadrants 0 and 2) and their double
  forms (funct3 001 and 101 of quadrants 0 and 2);
* ``fmt`` other than 00 in OP-FP and in the four fused multiply-adds;
* ``rm`` 101 or 110 in an instruction that has an ``rm`` field;
* ``rm`` 111 while ``frm`` holds 101, 110 or 111, with ``frm`` as every older
  instruction has left it;
* the funct3 values that the table does not list for ``fsgnj``, ``fmin``,
  ``fmax``, the compares and ``fclass``, ``fsqrt.s`` with ``rs2`` other than
  0, ``fclass.s`` with ``rs2`` other than 0, ``fcvt`` with ``rs2`` other
  than 0 or 1, and every other funct7;
* every RV32C encoding that the ISA manual reserves, or sets aside for custom
  use or for RV64.

HINTs run as no-ops. An illegal float instruction takes its place in the
exception order of *Timing* like any other illegal instruction.

Arithmetic
~~~~~~~~~~

Results follow IEEE 754-2019 for binary32, with the choices that the RISC-V
ISA manual makes where the standard leaves one open:

* Subnormal inputs and results are kept at full precision. Nothing is
  flushed to zero.
* Tininess is detected after rounding. Underflow (UF) is raised when a
  result is tiny and inexact, so an exact subnormal result raises nothing.
* On overflow the result is infinity in RNE and RMM, and in RUP for a
  positive and RDN for a negative result. Otherwise it is the largest finite
  number with the result's sign. OF and NX are raised.
* Every NaN that an arithmetic instruction, ``fmin.s`` or ``fmax.s``
  returns is the canonical NaN 0x7FC00000. No payload is carried through.
* The three sign-injection instructions copy ``rs1`` apart from the sign bit
  whatever it holds, so a NaN keeps its payload and its quiet bit, and they
  raise no flag. ``fsgnjn.s a0, a1, a1`` with ``a1`` = 0x7FC01234 gives
  0xFFC01234 and leaves ``fflags`` alone.
* A sum of exactly zero from operands of opposite sign is +0, except in RDN,
  where it is -0. The fused multiply-adds apply this rule to the exact
  product and the addend, after their negations. ``fmul.s`` has no addend, so
  the sign of a zero product is the XOR of the operand signs in every mode.
  The square root of -0 is -0.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - flag
     - raised by
   * - NV
     - a signaling NaN operand of an arithmetic instruction, a conversion to
       integer, ``fmin.s``, ``fmax.s`` or ``feq.s``; any NaN operand of
       ``flt.s`` and ``fle.s``; the difference of two infinities of the same
       sign in an add, a subtract or a fused multiply-add; zero times
       infinity in ``fmul.s`` and in a fused multiply-add (also when ``rs3``
       is a quiet NaN); 0/0 and infinity/infinity; the square root of a
       number below -0; a conversion to integer of a NaN or of a value that
       rounds outside the integer range
   * - DZ
     - a finite nonzero number divided by zero, which gives an infinity with
       the XOR of the signs
   * - OF
     - a rounded result above the largest finite number
   * - UF
     - a tiny and inexact result
   * - NX
     - a rounded result that differs from the exact one, and every overflow,
       but never a conversion to integer that raises NV

``fmin.s`` and ``fmax.s`` order -0 below +0. With one NaN operand they
return the other operand, and with two NaNs the canonical NaN. They raise NV
only for a signaling NaN. ``feq.s`` returns 1 for equal operands (+0 equals
-0) and 0 when either is a NaN. ``flt.s`` and ``fle.s`` return 0 when either
operand is a NaN. ``fclass.s`` sets exactly one bit of ``rd``.

==========  ===========================
bit         ``rs1`` is
==========  ===========================
0           -infinity
1           a negative normal number
2           a negative subnormal number
3           -0
4           +0
5           a positive subnormal number
6           a positive normal number
7           +infinity
8           a signaling NaN
9           a quiet NaN
==========  ===========================

The conversions to integer round by ``rm``. A NaN, or a value that rounds
outside the range, gives the saturated result below and raises NV alone.
``fcvt.wu.s`` of a negative value that rounds to 0 (-0.3 in RTZ) gives 0 with
NX only. The conversions from integer are exact or rounded by ``rm`` with NX.

=================================================  ==============  ==============
``rs1``                                            ``fcvt.w.s``    ``fcvt.wu.s``
=================================================  ==============  ==============
rounds below the range, or -infinity               0x80000000      0
rounds above the range, or +infinity               0x7FFFFFFF      0xFFFFFFFF
NaN of either kind and sign                        0x7FFFFFFF      0xFFFFFFFF
=================================================  ==============  ==============

Float CSRs
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 10 60 18

   * - CSR
     - number
     - fields and behaviour
     - reset
   * - ``fflags``
     - 0x001
     - accrued flags: NV (bit 4), DZ (3), OF (2), UF (1), NX (0). A float
       instruction ORs its flags in when it commits.
     - 0
   * - ``frm``
     - 0x002
     - rounding mode of the dynamic ``rm`` (bits 2:0). Every 3-bit value can
       be written, and 101 to 111 make dynamic-mode instructions illegal.
     - 0
   * - ``fcsr``
     - 0x003
     - ``frm`` in bits 7:5 and ``fflags`` in bits 4:0, the same state
     - 0

The three are user CSRs, readable and writable in U-mode and M-mode and by
the debug register access port by their numbers. Bits above the fields read 0
and ignore writes. Both resets clear them. ``mstatus.FS`` (bits 14:13) and
``mstatus.SD`` (bit 31) read 0 and ignore writes, as the Zfinx chapter of the
ISA manual requires, so no float instruction or ``fcsr`` access ever traps on
them, and ``misa`` keeps F, D and Q clear.

A float instruction that commits in WB cycle ``w`` has its flags in
``fflags`` from ``w+1``. A float instruction that is flushed (by a trap, an
interrupt, a debug entry, a WB redirect or an EX redirect of an older
instruction) writes neither ``rd`` nor a flag. The issue rule of *Timing*,
section *Float instructions*, makes a dynamic-mode instruction see every older
write of ``frm`` or ``fcsr``.

Requests that meet
------------------

Each TCM has one arbiter that grants one requester a cycle. In priority order
the requesters are:

#. the initializer;
#. the slave port in its slot;
#. the hart's data access (a load, or a store's read or write);
#. fetch (ITCM only);
#. the slave port outside its slot;
#. the scrubber.

A requester that loses repeats its request. The details, and what every
requester sees when two meet on one word, are in *TCM subsystem*. The
outcomes that matter at the ports are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - requests
     - outcome
   * - hart and slave port on one TCM word
     - The words are written in the order their writes are granted. A
       requester that holds the word between the read and the write of a
       read-modify-write updates its copy with every write by another
       requester, so no merge is written over a newer write. Which of two
       same-cycle requests goes first follows the priority above.
   * - hart load and slave write on one word
     - The load returns the word with every write granted before its MEM
       cycle, one granted in a slot between its read and its MEM cycle
       included.
   * - slave port and the hart on one TCM outside a slot
     - The hart's data access and fetch win, and the slave port repeats its
       request. In strict mode the slave port thus reaches DTCM, and ITCM
       for reads, only in cycles the hart leaves free, and it waits as long
       as the hart keeps that TCM busy in every cycle. In slot mode it owns
       one cycle in 16 on both TCMs as well.
   * - slave write into ITCM and the running hart
     - The write waits for a slot, opened for it in strict mode. A partial
       beat reads its word in one such slot, which freezes the hart and
       flushes nothing, and writes it in the next. In the slot
       that writes, the BTIC is flushed, and the hart refetches from the pc
       after its last commit as a WB redirect anchored at the slot. Its next
       instruction issues in the fourth cycle after the slot when no other
       cycle is frozen.
   * - scrub and a write to one word
     - The write wins. A scrub is dropped when its word is written before it
       runs, so it never brings back old data. A scrub changes no data and
       flushes nothing.
   * - fetch and a data access on ITCM
     - The data access takes both banks for its cycle and fetch repeats. The
       cost is fixed by the frozen cycles of *Timing*.
   * - initializer and anything
     - The initializer owns both TCMs until it has finished. The hart has not
       started and the slave port accepts nothing.
   * - core reset and a TCM write in progress
     - Requests are blocked a cycle before the hart resets (see the reset
       section), so no write is torn.
   * - two error reports on one TCM in one cycle
     - One is captured and the overflow bit is set, in the fixed order given in
       *TCM subsystem*.
   * - capture clear and a new error report in one cycle
     - The clear comes first, and the report is captured as the first one
       after it.
   * - slave read and slave write on one word
     - The order is free between the channels while both bursts are open. A
       read whose address handshake comes after a write burst's B response
       returns the written data, because B comes after the last beat is
       written.
   * - two slave beats on one word
     - The beats of one channel are served one at a time in burst order. A
       narrow or FIXED write burst into one word therefore writes its beats
       in turn, a partial one as its own read-modify-write, and each partial
       beat into ITCM takes its two slots.
   * - BTIC flush and a BTIC lookup
     - A flush clears every valid bit and every pending fill in its cycle,
       locked entries included. A hit supplies all 16 bytes in one cycle, so a
       flush never falls inside a supply. The flush comes with a refetch, so
       every later lookup in program order sees the cleared BTIC.
   * - interrupt and an exception in one WB cycle
     - The interrupt is taken, and the instruction with the exception does not
       commit (see *Timing*, section *Interrupts*). It runs again after the
       handler returns.
   * - interrupt and a mispredict redirect in one cycle
     - The interrupt's redirect wins. The branch is flushed with everything
       younger than WB and runs again after the return. Entry takes its
       10 cycles.
   * - interrupt and an ``mret`` or a controller CSR write in WB
     - The interrupt is not taken in that cycle. An ``mret`` may chain
       instead, and after a CSR write the request comes back at the earliest
       three cycles later, computed from the new settings. A write to
       ``mirqid`` counts too. This holds in M-mode, where they commit. In
       U-mode both are illegal, and the interrupt wins over their exception
       as over any other.
   * - interrupt and a write to ``mstatus`` or ``mie`` in WB
     - The take is decided on the enables as they stand at the start of the
       cycle. The write commits first and the entry is applied on top, so
       MPIE receives the MIE just written.
   * - an edge on a source in the cycle its pending bit is cleared
     - The edge is a new event and the bit stays set, whether a write to
       ``mirqpend`` or the source's own entry clears it.
   * - slave slot and interrupt entry
     - A slot that falls inside an interrupt entry or a tail chain is taken in
       the first cycle after the handler issues, so entry stays at 10 cycles.
       With stacking, a slot inside a stacked entry or a stacked ``mret`` is
       owed and taken after it, and two owed slots are taken in consecutive
       cycles (*Timing*, section *Owed slots*).
       A slot in cycle 0 or 1 of a request freezes the hart as usual, and
       the take still comes in cycle 2. When the slot in cycle 1 writes ITCM,
       the take wins over its refetch and WB commits as at any take. The timing model counts the slot where
       it is taken.
   * - ``wfi`` woken in a slot cycle
     - A wake that can be taken is taken in its own cycle and holds the slot
       as any take does. A ``wfi`` that only commits does so in the first
       cycle after the slot.
   * - PMP write and fetch
     - The write refetches, so every instruction after it is fetched and
       checked under the new settings, BTIC hits included.
   * - debug halt request and an interrupt
     - The halt wins. The interrupt stays pending and is taken after the
       resume, unless its entry had begun, in which case the halt waits for
       the handler's issue and ``dpc`` is the handler's address. After a
       stacked entry the halt waits until the frame is checked. The
       handler's first instructions are in WB by then and commit in the halt
       cycle, so ``dpc`` is the pc after them. A source
       that still requests is taken at the earliest in the cycle after the
       resume cycle ``r``, so its handler issues in ``r+8``.
   * - debug halt and a ``wfi`` waiting in WB
     - The ``wfi`` commits in the halt cycle, and ``dpc`` is the instruction
       after it.
   * - debug halt request and a slot, a slave ITCM write refetch or an
       ``mret`` in WB
     - The halt is taken in the first cycle after them. A slave write's
       refetch comes in the first unfrozen cycle after its slot, or, behind a
       peripheral access, in the cycle in which the access commits, where a
       halt due is taken and replaces the refetch.
   * - interrupt or debug halt and a peripheral access
     - A take or a halt that would fall while the access waits for its
       response comes in the cycle in which the access commits, after it. The
       take needs the request still there in that cycle, so a level source
       that drops during the wait is not taken. An interrupt taken in the
       cycle of an access that faulted wins over the fault, and the access
       goes out again after the handler returns.
   * - slave write into ITCM and a peripheral access
     - The access is kept from its first WB cycle until it commits, because
       it may already be on the bus. The refetch waits for the cycle in which
       the access commits and leaves from there to the pc after that cycle's
       last commit. A trap, an interrupt take or a debug halt in that cycle
       replaces it.
   * - core reset and a master transfer
     - The transfer completes on the bus and its response is dropped. The
       restarted hart's first access waits until it has finished.
   * - slave write and a frame write on one DTCM word
     - The frame's writes go through the hart's data access, which the
       arbiter grants in the cycle of each write, so a slave write to a
       frame word lands after the frame's write and wins.
   * - scrub of a frame word
     - The scrub is dropped, because the frame writes the word before the
       scrub runs.
   * - a handler's DTCM access and the frame's writes
     - The frame owns the hart's DTCM request during its writes, and the
       handler's loads and stores wait a fixed number of cycles for it
       (*Timing*, section *Stacked entry*).
   * - the fault of a failed frame and a slave write's refetch or a debug
       halt in one cycle
     - The fault is taken and replaces the refetch. The halt is taken in the
       next cycle, with ``dpc`` at the fault handler.
   * - interrupt and the reads of a stacked ``mret``
     - The ``mret`` chains in the first cycle in which the chain condition
       holds, and a chain wins over a read fault due in the same cycle.
   * - debug register write while halted and the frame
     - Halts are held back while a frame is written and while a stacked
       ``mret`` reads, so a register access never meets them. A write of
       ``x2`` or ``mscratch`` while halted is an ordinary write, and it moves
       the frame that the next stacked ``mret`` reads.
   * - core reset during a frame's writes or a stacked ``mret``'s reads
     - Stacking stops with the hart's reset. Frame words already written stay
       in DTCM and nothing more is written. The arbiter and DTCM run on.
   * - system reset during a frame's writes or reads
     - Everything is reset and the initializer runs, as for any system reset.

Rules of the second review
--------------------------

A second review of the plan settled these rules (DR-13 to DR-17 in *Design
review*). All five are built.

#. A BTIC hit is checked against the current PMP settings and privilege in
   the cycle after the lookup. The fault flags travel with the instructions
   the hit supplies, so a hit never bypasses the execute-permission check.
#. The core reset is synchronized on both edges and blocks the hart's
   requests one cycle before it resets the hart, as described under *Core
   reset*.
#. BTIC entries and pending fills store the uncorrectable-error flag of every
   packet they hold and pass it on with every hit, so a double error fetched
   into the BTIC still faults if its instruction commits.
#. A divide ends its issue group, so an interrupt that abandons it never has
   to repeat a younger partner.
#. Slave-port writes into ITCM are performed only in slot cycles, in both
   arbiter modes. In strict mode a slot is opened only for a pending ITCM
   write, also while the hart is in reset. A slot that writes ITCM flushes the
   BTIC and makes the hart refetch from its next commit point, as a WB
   redirect anchored at that slot cycle. The cost is then fixed by the slot
   counter (*Timing*, section *Slave writes into ITCM*).

Delayed lockstep
----------------

With ``LOCKSTEP`` at 1 the block holds a second copy of the hart, the checker
hart, which runs the same program two cycles behind the main hart and drives
nothing. Every input of the main hart reaches the checker hart through a
two-flop delay line, and the checker hart's reset is the main hart's reset
delayed by the same two flops. Every compared output of the main hart is
compared with the checker hart's output two cycles later. The hart keeps
running after a difference, and the safety controller decides what to do.

The comparison covers the hart: fetch, BTIC, back end, CSRs, PMP, interrupt
controller and debug. The TCM arrays, both TCM arbiters with their
initializers, scrubbers and captures, the slave port, the master port, the
reset control, the slot counter, the interrupt synchronizers and the
lockstep unit itself are outside it.

Groups
~~~~~~

The compared outputs form eight groups, one bit of ``lockstep_groups_o``
each. The names are those of the hart's ports (*Simulation model*). A bit in
the third column is compared in every cycle. A field in the fourth column is
compared only in a cycle in which the condition holds on the main hart's
output of that cycle.

===  ==========  ========================================  ==================================================
bit  group       always compared                           compared when
===  ==========  ========================================  ==================================================
0    fetch       ``itcm_fetch_req_o``: ``req``,            ``even_addr`` when ``req`` and ``even_en``,
                 ``even_en``, ``odd_en``                   ``odd_addr`` when ``req`` and ``odd_en``
1    ITCM data   ``itcm_data_req_o``: ``req``, ``we``      ``addr`` when ``req``, ``wdata`` when ``req`` and
                                                           ``we``
2    DTCM data   ``dtcm_data_req_o``: ``req``, ``we``      as for ITCM data
3    ECC         ``valid`` of ``itcm_fetch_even_ecc_o``,   ``uncorrectable``, ``addr``, ``syndrome`` and
                 ``itcm_fetch_odd_ecc_o``,                 ``data`` of a report when its ``valid``
                 ``itcm_data_ecc_o``, ``dtcm_data_ecc_o``
4    peripheral  ``periph_req_o.valid``, ``periph_ack_o``  ``write``, ``addr``, ``size``, ``wstrb`` and
                                                           ``priv_m`` when ``valid``, ``wdata`` when
                                                           ``valid`` and ``write``
5    debug       ``dbg_halted_o``, ``dbg_havereset_o``,    ``dbg_reg_rdata_o`` when ``dbg_reg_done_o``
                 ``dbg_reg_done_o``, ``dbg_reg_error_o``
6    status      ``sleep_o``, ``ecc_uncorrectable_o``,
                 ``slot_hold_o``, ``arb_slot_mode_o``,
                 ``itcm_capture_clear_o``,
                 ``dtcm_capture_clear_o``
7    register    ``regfile_we_o`` of both ports            ``regfile_waddr_o`` and ``regfile_wdata_o`` of a
     file                                                  port when its ``regfile_we_o``
===  ==========  ========================================  ==================================================

The frame writes and reads of register stacking are requests on
``dtcm_data_req_o``, and an ``mret`` restores its registers through the
register-file write ports, so both are compared in their groups. The commit
trace is not compared. It is a simulation model, and the register-file write
ports carry what it would add.

Detection
~~~~~~~~~

Let a compared bit of the main hart differ in cycle ``t`` from the same bit
of the checker hart in cycle ``t + 2``. Then ``lockstep_error_o`` and the
group's bit of ``lockstep_groups_o`` are high from cycle ``t + 4`` on. The
main hart's output passes three flops and the checker hart's one, and the
compare result of each group is registered into its flag. The error and the
flags never rise without such a difference, or a self-test compare.

Both stay high until a clear or ``rst_ni``. A clear sampled high at the edge
that ends cycle ``c`` empties them in cycle ``c + 1``, except that a
difference whose flags would rise at that edge still sets them: the error
and the groups of that difference are then high in cycle ``c + 1``, and the
other groups are low. A clear wins only over older differences.

Resets
~~~~~~

``rst_ni`` resets both harts, the flags, the error and the self-test at
once. The delay lines have no reset. The checker hart is in reset while its
input line refills, and the compare starts with the outputs of the cycle that
begins with the release of the synchronized system reset (edge 2 in the
example of *System reset*), so the first flag could rise in the cycle that
begins at edge 6. The main hart is still in reset then, and no reset of
either kind raises a flag in a fault-free block.

A core reset reaches the checker hart two cycles after the main hart, like
every other input, so the two harts stay in step through it. It leaves the
flags, the error and a running self-test alone. After an error the safety
controller brings the harts back in step with a core reset, and then clears
the error.

Self-test
~~~~~~~~~

While the self-test runs, one bit of every group on the checker side is
inverted before the compare, whatever the valid conditions say, and the
inverted bit walks through the group's bits, one a cycle. A test compare sets
the flags and the error like any other compare, so the whole path to
``lockstep_error_o`` is exercised.

Let ``lockstep_test_i`` be high from cycle ``s`` to cycle ``e`` (sampled at
the edges that end those cycles). The test compares are made in cycles
``s + 1`` to ``e + 1``. In test compare ``k`` (``k`` = 0 in cycle ``s + 1``)
the inverted bit of a group of ``W`` bits is bit ``k mod W``, counted from
bit 0 of the group. A bit whose valid condition does not hold is compared as
zero on both sides before the inversion, so a test compare finds every group
different in a fault-free block. The widest group has ``W_max`` = 348 bits
(ECC), and the walk is complete with test compare ``W_max - 1``.

``lockstep_test_fail_o`` falls in cycle ``s + 1``. It rises in cycle
``s + k + 2`` if test compare ``k`` finds a group without a difference, and
in cycle ``e + 2`` if the test ends before its walk completed. It then stays
high until the next rising edge of ``lockstep_test_i`` or ``rst_ni``. A
clear does not change it.

The safety controller's procedure is:

#. raise ``lockstep_test_i`` for at least ``W_max + 4`` cycles, and lower it;
#. two cycles later expect ``lockstep_error_o`` high, every bit of
   ``lockstep_groups_o`` high and ``lockstep_test_fail_o`` low;
#. raise ``lockstep_clear_i`` for one cycle.

A genuine difference during a test is not told apart from the test's own.

Requests that meet in the lockstep unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - clear and a new difference at one edge
     - The difference wins: its groups and the error are set, the others
       are cleared.
   * - clear during a self-test
     - The flags are cleared at that edge and set again by the test compare
       of the same edge, so the clear has no lasting effect.
   * - self-test raised or lowered in the cycle of a difference
     - The difference sets its flags as usual. A test compare and a
       difference in one group give one flag, and a difference that cancels
       the inverted bit makes the test fail.
   * - core reset during a self-test, or with the error set
     - No effect on the test, the flags or the error.
   * - ``rst_ni`` during a self-test, or with the error set
     - The test stops, and the flags, the error and ``lockstep_test_fail_o``
       are cleared. A test request still high after the release starts a new
       test.

With ``LOCKSTEP`` at 0 neither the checker hart nor the lockstep unit is
built. ``lockstep_error_o`` and ``lockstep_groups_o`` are driven low,
``lockstep_clear_i`` is not used, and ``lockstep_test_fail_o`` is
``lockstep_test_i`` delayed by one flop (low in reset), so a safety
controller's start-up test fails on a block without a checker.

Simulation model
----------------

The points below exist only in simulation. They are part of the simulation
model that testbenches use, not of the hardware, and synthesis never sees
them.

Harts
~~~~~

The main hart is ``dut.u_core`` and the checker hart, with ``LOCKSTEP`` at
1, is ``dut.gen_lockstep.u_checker_core``. Both are instances of
``ams_core``. The compared outputs of *Delayed lockstep* are ports of
``ams_core`` with the names used there, of the types ``ams_pkg::itcm_fetch_req_t``,
``ams_pkg::tcm_req_t``, ``ams_pkg::tcm_ecc_report_t`` and
``ams_master_pkg::periph_req_t``. The register-file write ports are
``regfile_we_o[1:0]``, ``regfile_waddr_o[1:0][4:0]`` and
``regfile_wdata_o[1:0][31:0]``, one index for each write port of the
register file, and a write of ``x0`` appears on them as any other.

Commit trace
~~~~~~~~~~~~

``dut.commit_trace`` in ``ams_top`` has the type ``ams_pkg::commit_trace_t``.
Its ``cycle`` field counts cycles from cycle 0 of *Timing*. It has two lanes
of type ``commit_lane_t``. ``lane0`` holds the older instruction, and a cycle
with one commit uses ``lane0``. A lane is valid in the WB cycle in which its
instruction retires or traps, and never in a frozen cycle.

==============  =====  ================================================================
field           width  meaning
==============  =====  ================================================================
``valid``       1      the instruction retired, or trapped (``trap`` set)
``pc``          32     its address
``instr``       32     its bits, 16-bit forms in bits 15:0 with bits 31:16 zero
``rd_we``       1      it writes a register other than ``x0``
``rd``          5      the register
``rd_wdata``    32     the value written
``mem_we``      1      it is a store that wrote
``mem_addr``    32     byte address of the store
``mem_strb``    4      byte lanes written within the aligned 32-bit word
``mem_wdata``   32     store data placed in those lanes
``trap``        1      it trapped and did not retire
``trap_cause``  32     the ``mcause`` value written
``trap_tval``   32     the ``mtval`` value written
==============  =====  ================================================================

A trapping instruction has ``rd_we`` and ``mem_we`` clear. Fields that their
valid bits do not cover carry no meaning.

RAM backdoor
~~~~~~~~~~~~

The simulation model of the RAM wrapper starts from random contents chosen by
the simulator seed. Its instances are ``dut.u_itcm.u_ram_even`` and
``dut.u_itcm.u_ram_odd`` (4096 words each) and ``dut.u_dtcm.u_ram`` (4096
words). For a byte address ``A`` in ITCM the word is
``w = (A - 0x8000_0000) >> 3``, its bank is ``w & 1`` (1 is odd) and its index
in the bank is ``w >> 1``. In DTCM the index is ``(A - 0x8010_0000) >> 3``.

Every instance has the storage array ``mem`` and these functions:

* ``function void backdoor_write(int unsigned index, logic [71:0] word)``
  writes a raw word;
* ``function logic [71:0] backdoor_read(int unsigned index)`` returns a raw
  word;
* ``function void flip_bit(int unsigned index, int unsigned bit_index)``
  inverts one bit of a word.

A word is ``{check[7:0], data[63:0]}``, with little-endian data (byte offset
``k`` in bits ``8k+7:8k``). The check bits follow the code in *TCM
subsystem*, so a testbench that writes by backdoor must encode them
itself. Programs are loaded after the initializer has finished and before the
core reset is released, because the initializer overwrites every word.
