Debug
=====

The hart implements the core side of the RISC-V debug specification. An
external debug module, which lives in the testbench, halts and resumes the
hart, single-steps it and reads and writes its registers through the debug
ports. There is no program buffer and no abstract command beyond register
access, so a halted hart executes nothing at all. Memory is reached through the
AXI slave port.

The control sits in ``ams_debug`` (``rtl/debug``) inside the back end, beside
the CSR file. It holds the halt state, the step state, ``dcsr``, ``dpc`` and
``dscratch0``, the have-reset flag and the register access port, and it
contains the four breakpoint comparators, ``ams_debug_breakpoint``. The halt
itself is taken in WB by ``ams_wb_commit``, in the same way as an interrupt.
Everything is reset by the hart reset.

Halt
----

``dbg_halt_req_i`` is a level. It is registered, and the halt is taken at WB
in the next cycle. When the debug module raises the request in cycle ``c``,
the halt is taken in cycle ``c+1`` and ``dbg_halted_o`` is high from ``c+2``
on, with ``dbg_running_o`` low. The debug module should drop the request once
it sees ``dbg_halted_o``.

The halt cycle works like an interrupt take. The instructions in WB commit,
unless one carries an exception, which then does not commit and does not trap.
A ``wfi`` that waits in WB commits too. Everything younger is flushed, a store
in MEM does not write and a running divide is abandoned. The hart then saves
its state:

* ``dpc`` is the pc of the next instruction in program order that did not
  commit (the divide, for an abandoned divide);
* ``dcsr.cause`` is 3 and ``dcsr.prv`` the privilege the hart ran in;
* the privilege becomes M.

While halted the hart issues nothing, takes no interrupt and leaves
``mepc``, ``mcause`` and ``mstatus`` alone. The counters keep counting,
because ``stopcount`` is 0, while ``minstret`` stays put since nothing retires.
Fetch refills its queue from ``dpc``, which is harmless.

A halt is held back in these cases, and taken in the first cycle after them:

* a frozen cycle (a slave slot), and the cycle in which a slave write into
  ITCM makes the hart refetch;
* an ``mret`` in WB, so that ``dcsr.prv`` gets the privilege the ``mret``
  returns to;
* an interrupt entry or tail chain, from the take cycle ``w`` to the
  handler's issue in ``w+7``, so that ``dpc`` is the handler's address.

A halt request has priority over interrupts. An interrupt that could be taken
in the halt cycle stays pending and is taken after the resume, at the earliest
in the cycle after the resume cycle ``r``, so its handler issues in ``r+8``.

Resume
------

``dbg_resume_req_i`` is registered as well. When it is seen while the hart is
halted and no register access is in progress, the resume is taken in the next
unfrozen cycle ``r``. The privilege becomes ``dcsr.prv`` and the hart restarts
at ``dpc`` with a WB redirect, which the release rule treats like any other
(anchor ``r``, K = 3). Without frozen cycles the first instruction issues in
``r+4`` and commits in ``r+7``.

For example, the debug module raises ``dbg_resume_req_i`` in cycle 100. The
resume is taken in 101, ``dbg_halted_o`` falls and ``dbg_running_o`` rises in
102, the instruction at ``dpc`` issues in 105 and commits in 108. A halt
request that is still high after the resume halts the hart again.

A slave write into ITCM makes the hart refetch while it is halted too, in the
first unfrozen cycle after the write's slot, and a resume is held back in that
refetch cycle as a halt is. A resume that would be taken there is taken in the
next unfrozen cycle instead. This holds in slot mode and in strict mode, for
the write slot of every beat, whether all of its strobes are set or only some.
The read slot of a partial beat writes nothing and holds nothing back. The
debug module must keep the request high until it sees ``dbg_running_o``, so
that a resume held back in this way is still requested in the next cycle.

For example, with the hart halted, a slave write lands in slot cycle 200 and
the debug module raises ``dbg_resume_req_i`` in 200. Cycle 201 is the refetch
cycle, so the resume is taken in 202 and ``dbg_halted_o`` falls in 203.

Single step
-----------

With ``dcsr.step`` set, a resume lets exactly one instruction issue. It issues
alone, in slot A, interrupts are disabled from the resume until the hart is
halted again (``stepie`` is 0) and a ``wfi`` retires at once. When the
instruction leaves WB in cycle ``w``, by committing or by trapping, the hart
halts in ``w+1`` with ``dcsr.cause`` 4 and is halted from ``w+2``. A divide
leaves WB when it finishes.

``dpc`` is then the next instruction in program order: the branch target, the
return address of an ``mret``, or the trap handler when the instruction took an
exception (which updates ``mepc``, ``mcause`` and ``mtval`` as usual). Counted
from the request, a step of anything but a divide raises ``dbg_halted_o``
again exactly 10 cycles after ``dbg_resume_req_i`` was raised, in the absence
of frozen cycles. For a request in ``q`` the resume is taken in ``q+1``, the
instruction issues in ``q+5`` and commits in ``q+8``, and the hart halts in
``q+9``.

A step that meets an ``ebreak`` with the matching ``ebreakm`` or ``ebreaku``
set, or a breakpoint comparator with the debug action, halts with that cause
instead. A halt request during a step wins over the step.

ebreak
------

``ebreak`` and ``c.ebreak`` enter debug mode instead of raising the breakpoint
exception when ``dcsr.ebreakm`` is set and the hart is in M-mode, or
``dcsr.ebreaku`` is set and it is in U-mode. The instruction does not commit.
It is taken in its WB cycle as above, with ``dcsr.cause`` 1 and ``dpc`` the
address of the ``ebreak``, so a plain resume runs it again. The debug module
moves ``dpc`` past it or restores the original instruction first.

Debug registers
---------------

``dcsr``, ``dpc`` and ``dscratch0`` exist only in debug mode. An access from a
running hart is an illegal instruction, so in practice they are reached
through the register access port. ``tselect`` is not implemented.

=============  =====  ===========================================================  =====
CSR            num.   fields                                                       reset
=============  =====  ===========================================================  =====
``dcsr``       0x7B0  bits 31:28 ``xdebugver``, reads 4                            see
                                                                                   left
                      bit 15 ``ebreakm``, bit 12 ``ebreaku``                       0
                      bits 8:6 ``cause``, read only                                0
                      bit 2 ``step``                                               0
                      bits 1:0 ``prv``, 00 or 11 (others keep the old field)       11
                      ``stepie``, ``stopcount``, ``stoptime``, ``mprven`` and
                      ``nmip`` read 0, as do all other bits
``dpc``        0x7B1  bits 31:1, bit 0 reads 0                                     0
``dscratch0``  0x7B2  32 bits                                                      0
=============  =====  ===========================================================  =====

================  =======  ===================================
``dcsr.cause``    value    reason
================  =======  ===================================
ebreak            1        ``ebreak`` with ``ebreakm``/``ebreaku``
trigger           2        breakpoint comparator, debug action
halt request      3        ``dbg_halt_req_i``
step              4        end of a single step
================  =======  ===================================

When two causes meet in one cycle the instruction's own (1 or 2) is recorded
ahead of a halt request, and a halt request ahead of a step.

Register access port
--------------------

The debug module raises ``dbg_reg_req_i`` with ``dbg_reg_we_i``,
``dbg_reg_regno_i`` and ``dbg_reg_wdata_i`` and holds them until
``dbg_reg_done_o`` pulses. The request is captured in its first cycle ``a``,
the access is made in ``a+1`` and ``dbg_reg_done_o`` is high for the single
cycle ``a+2``, with ``dbg_reg_rdata_o`` and ``dbg_reg_error_o`` valid beside
it. A frozen cycle delays the access by one cycle each, so done then comes
later. The request must be low in the cycle after done, otherwise it starts a
new access.

=================  =======================================================
``regno``          register
=================  =======================================================
0x0000 to 0x0FFF   the CSR with that number, under the CSR file's rules in
                   M-mode
0x1000 to 0x101F   ``x0`` to ``x31`` (``x0`` reads 0 and ignores writes)
anything else      error
=================  =======================================================

An access finishes with ``dbg_reg_error_o`` when the hart is not halted, when
the register does not exist, or when the CSR file finds the access illegal
(for example a write to a read-only CSR). A failed access changes nothing and
reads 0. A read-only access never has side effects, and a write has the same
effect as the matching ``csrrw`` would, except that it needs no redirect,
because the resume redirects anyway. Since the hart runs in M-mode while
halted, every machine CSR is reachable whatever ``dcsr.prv`` says.

The port uses the register file's first read port and first write port and
the CSR file's access port. All three are free while the hart is halted,
because the pipeline is empty and nothing issues. A resume waits until an
access in progress is done. The port answers no request while the hart is in
reset.

Breakpoint comparators
----------------------

Four comparators watch the pc of the instructions about to issue. Each one
compares a halfword address with the address of the instruction's first
halfword, in either privilege mode, so a 32-bit instruction matches only at its
own address.

===============  ===========  ======================================================  =====
CSR              number       fields                                                  reset
===============  ===========  ======================================================  =====
``mbpaddr0``     0x7E0 to     bits 31:1 the halfword address, bit 0 reads 0           0
to ``mbpaddr3``  0x7E3
``mbpctrl``      0x7E4        bits 3:0 enable of comparators 3 to 0, bits 7:4 their   0
                              action (0 breakpoint exception, 1 debug mode), other
                              bits read 0
===============  ===========  ======================================================  =====

A match is checked when the instruction at that address would issue. The
instruction is then replaced in ID, issues alone like an illegal instruction
and does nothing. At WB it either raises the breakpoint exception (``mcause``
3, ``mtval`` its pc) or enters debug mode with ``dcsr.cause`` 2 and ``dpc``
its pc. When several comparators match, the lowest-numbered one decides the
action. A match comes ahead of an instruction access fault on the same
instruction.

A matched instruction that was slot B of a possible pair issues in the next
cycle instead, as slot A. For example, with comparator 0 set on the ``addi``
at 0x8000_000C and the ``addi`` at 0x8000_0008 before it, a resume at
0x8000_0008 taken in cycle ``r`` issues that ``addi`` in ``r+4`` and the
replaced one alone in ``r+5``, which enters debug mode at WB in ``r+8``.

A resume at a matched address matches again, so the debug module disables the
comparator, steps over the instruction and enables it again, and an exception
handler moves ``mepc`` on or disables the comparator. The registers are
machine CSRs in the custom range, so every write to them is a refetching CSR
write and the next instruction already sees the new setting.

Have-reset
----------

``dbg_havereset_o`` is set by every hart reset (a system reset included) and
stays high until ``dbg_ackhavereset_i`` is seen high. It is low from the cycle
after the acknowledge.

Core reset
----------

``ams_debug`` runs on the hart reset, so a core reset clears the halt and
step state, the debug CSRs, the comparators, both registered requests and the
register port. The registered halt request samples ``dbg_halt_req_i`` again
from the first edge after the hart's reset is released, and a halt is taken
only once the back end runs, so a request held through the reset halts the
hart in its cycle 0. WB is empty then and the commit pc holds the boot
address, which becomes ``dpc``. The boot redirect still reaches fetch, but
nothing issues while the hart is halted.

The register port's state is cleared with the rest, which is how an access
caught by the reset loses its ``done``. An access made in the last cycle
before the hart's reset, while the requests are already blocked, has written
its register, and the reset then clears that register again. The one write
that survives is a clear of ``mitcmerr`` or ``mdtcmerr``, because the error
captures live in the TCM subsystem.

The resume request is registered in the same way and is looked at once the
halt state is set at the end of the halt cycle. A request seen in the halt
cycle is therefore taken in the next one, while a request that was dropped
before the halt cycle is lost.

Checks and tests
----------------

``ams_debug_checker`` is bound to ``ams_debug`` in simulation. It asserts that
nothing issues while the hart is halted, that a step issues one instruction,
that entries happen only while running and resumes only while halted, that
every entry cause is 1 to 4 and a step cause follows a step, that done comes
only after a request, lasts one cycle and carries every error, and that the
register port touches the register file and the CSR file only while the hart
is halted.

``make test-debug`` runs ``dv/unit/debug`` on the full core complex with a
debug-module model. A small loop program is loaded by backdoor, and the test
halts it at random points, checks every latency on this page, reads and writes
registers and CSRs, steps through the loop against its own model of the
program, and covers ``ebreak`` in both modes, both comparator actions, an
abandoned divide, an interrupt that becomes pending while the hart is halted
(not taken while halted or in a step, taken once after the resume), the
register port's errors and have-reset. The test does not use slot mode, so
the latencies it checks are those without frozen cycles. The programs in
``dv/tests/cases/debug`` drive the debug ports in the top-level suite,
checked against the reference model.
