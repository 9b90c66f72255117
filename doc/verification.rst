Verification
============

The top-level testbench runs one program on the full design and checks every
instruction it commits against the reference model, field by field and to the
cycle. The model is an instruction-level model in C, written from the
specification without reading the RTL, and it carries the rules of *Timing*.
Most programs also check their own results and end by storing a code to
``tohost``, so a program that goes wrong fails even where the model would
agree with the design.

Testbench
---------

``ams_tb`` (``dv/tb/ams_tb.sv``) instantiates ``ams_top`` as ``dut`` with its
final ports. The pieces around it are:

==================================  ============================================
file                                contents
==================================  ============================================
``dv/tb/ams_tb.sv``                 clock, resets, program loading, fault
                                    injection, reset scenarios, commit check
``dv/tb/ams_tb_pkg.sv``             DPI imports of the model, the check-bit
                                    encoder, TCM placement of a byte address
``dv/tb/ams_tb_irq.sv``             interrupt lines from a schedule, passed on
                                    to the model
``dv/tb/ams_tb_dma.sv``             DMA master on the slave port, with its own
                                    copy of both TCMs
``dv/tb/ams_tb_axi_responder.sv``   peripheral bus model on the AXI master port
``dv/tb/ams_tb_error_port.sv``      ``ecc_uncorrectable_o`` against the model's
                                    traps
``dv/tb/ams_tb_lockstep.sv``        our own compare of the two harts, the
                                    expected lockstep outputs, clear and
                                    self-test drivers
``dv/tb/run_program.sh``            runs one program and writes its result line
``dv/tb/summarize.sh``              summary against the known-failure list
``dv/tb/known_failures.txt``        programs that fail today, with the reason
``dv/tb/tb.mk``                     make targets
==================================  ============================================

The debug ports are driven by ``ams_tb_debug``, a debug module model that
runs the ``+dbg`` script of a program and checks the hart against the
reference model. Without a script they are held idle. The peripheral bus
model on the master port is described under *Peripheral bus* below.

``ams_tb_error_port`` checks ``ecc_uncorrectable_o`` in every cycle of every
program. The model predicts a pulse in the cycle after each trap that an
uncorrectable TCM word causes (a load, a store's read, an executed packet or
a frame read of a stacked ``mret``) and four cycles after a take whose vector
entry is uncorrectable, and the port must be high in exactly those cycles. A
SLVERR on the slave port or a bad packet that is never executed must
therefore give no pulse. When a core reset cuts a run, the comparison stops
at the cycle after the one in which the reset was asserted.

A script item ``hold`` raises the halt request during the next core reset
and holds it through the release. No commit then comes to place cycle 0, so
the testbench places it by the reset rule, three cycles after the release
(see *Reset programs*). ``rr:REG`` holds a read through a core reset and
expects the error in cycle 1, and ``rr:REG:0`` raises it in the first cycle
that sees the reset, so that its done would fall after the request block
has begun.

An access whose done has not come when the request block begins is
dropped. The debug module takes the block from the testbench's own copy of
the core reset synchronizer, whose second flop going low begins it. It then
checks that no done comes in the first blocked cycle, holds the request
through the reset and expects the error in cycle 1, as for ``rr``. When the
expected done cycle passes without a done before the block begins, the done
is reported missing.
``tb_catches_debug_drop`` runs ``debug_access_core_reset`` with the block
seen a cycle late (``+dbg_block_delay=1``), and the dropped read must then be
reported.

Start and program loading
~~~~~~~~~~~~~~~~~~~~~~~~~

Both resets start asserted. After ``rst_ni`` is released the testbench waits
for the TCM initializer (4096 cycles plus a margin of 64, ``+init_wait``
changes it), then writes every 8-byte word that holds a byte of the program
image into the RAM models by backdoor. The check bits come from the
testbench's own encoder, written from the column rule of the (72,64) code: the
56 byte values of weight 3 in ascending order for data bits 0 to 55 and the
first eight values of weight 5 for bits 56 to 63. Faults are injected next,
and then ``core_rst_ni`` is released. Every run starts from a random state
(``--random-init ams_top`` and the simulator seed), and the RAM models start
from random contents. With ``+dma_boot`` the same words go in through the
slave port instead, and each one is read back by backdoor with its check
bits before the hart starts.

The testbench works out the slot counter's value in cycle 0 from the number
of edges since the ``rst_ni`` release and hands it to the model, so that slot
mode can be predicted. ``+slot_phase=N`` holds the core reset until the
counter will read ``N`` in cycle 0, and ``+slot_phase=random`` picks ``N``
from the seed.

Commit check
~~~~~~~~~~~~

At every falling clock edge the testbench reads ``dut.commit_trace``. For each
valid lane, ``lane0`` first, it takes the model's next commit with
``ams_model_step`` and compares:

* the cycle, both as the trace's ``cycle`` field and as the testbench's own
  count of clock edges since the core reset release, after the offset between
  the two has been fixed by the first commit;
* ``pc``, ``instr``, the trap flag, and ``mcause`` and ``mtval`` of a trap;
* the register write (``rd`` and its value);
* the store (byte address, strobes and data).

Every ``mcycle`` and ``minstret`` read is therefore checked as a register
value. Two fields are left out on purpose. A register value that the model
marks as unpredictable (a capture or event count that a fetch, a flushed load
or slave traffic may have changed, see the model's notes) is not compared,
and neither are
the instruction bits of an instruction access fault, which have no defined
value. A lane 1 without a lane 0, an unknown valid bit, and a predicted commit
that has not come by its cycle are errors as well. The testbench also checks,
independently of the model, that the model commits the first instruction in
cycle 6 (issue in cycle 3).

A core reset ends a run with its first blocked cycle, in which the hart
still commits but holds no slot. The testbench drops ``core_rst_ni`` after
the check of run cycle ``R``, so the block begins in run cycle ``R + 2``, and
it hands that cycle to the model with ``ams_model_core_reset_block`` before
the first step. The first commit has not fixed the offset by then, so the
start rule's three cycles are assumed and checked at that commit. The
testbench's own copy of the synchronizer must then show the block beginning
in that cycle. Commits are compared up to and including the first blocked
cycle, and a commit predicted there that does not come is reported in the
cycle after.

Every write into the TCMs that the design commits also goes into the DMA
master's copy of both TCMs. At the end of the run every word of both TCMs,
check bits included, is compared with that copy, except the words that an
injected error made unreadable (``+no_check_memory`` turns the compare off).
A word with a single flipped bit is compared as well when the model knows
that a load, a store or a slave write corrected it, or a ``+dma_readback``
range read it with no other flipped word of its TCM, because it must then
hold corrected data with fresh check bits.

A stacked take writes its frame into DTCM without a commit, so the frames
reach the DMA master's copy another way. The model queues every frame access
it predicts, and after each step the testbench takes the queue with
``ams_model_frame_next``, which gives read or write, the address, both words
and the cycle of the DTCM request. Reads are dropped. A write goes into the
copy once the design has passed its cycle, so a core reset drops the writes
it cut off, and a slave write that lands later replaces the word, as in the
design. The run prints how many frame doublewords went in this way.

The run ends when the design commits the store that the model reports as the
end of the program. The value stored to ``tohost`` must be 1. A run that
reaches ``+max_cycles`` (300,000 by default) without it ends with ``$fatal``.
A hart that never reaches ``tohost``, such as one that faults forever after
a bad boot address, ends with ``+end_halted`` instead. The run then ends as
soon as the ``+dbg`` script is done, and the hart must be halted by then. It
passes only when the script compared at least one register read with the
model and the commit check compared at least ``+min_traps`` traps, which
``+end_halted`` requires to be 1 or more. Each of these checks must be able
to fail on ``boot_addr_outside``, which compares six traps and eight reads.
``tb_catches_trap_floor`` raises the floor to seven, ``tb_catches_end_running``
gives it a script that ends with a resume, and ``tb_catches_no_reads`` one
that halts the hart and reads nothing.
A mismatch is an ``$error`` that names the program, the cycle, the pc, the
field and both values, and after ``+max_errors`` (10) errors the run stops.

Interrupt lines
~~~~~~~~~~~~~~~

``ams_tb_irq`` drives ``irq_i`` from the schedule in ``+irq``. Each item
``C:S:L`` sets line ``S`` to ``L`` 1 ns after the edge that begins cycle ``C``
in the design's numbering, so the next edge samples it and the controller sees
it from cycle ``C + 2``, which the model is told as the line's cycle 0. The
whole schedule goes to the model before its first step, since it runs ahead of
the design, and a change that comes too late for its cycle is an error. The
design always has the controller, so the model has it too. ``+irq_off`` runs
the model without it, which only makes sense for a program that never touches
the controller. ``+irq_hold=S[,...]`` keeps line ``S`` high from the start
and through every core reset, until the schedule changes it. The
synchronizers are reset with the hart, so the model is told of the line
from cycle 1 of each run.

DMA master
~~~~~~~~~~

``ams_tb_dma`` is an AXI4 master on the slave port with its own copy of both
TCMs. It keeps one read and one write burst open at a time, picks INCR, WRAP
and FIXED bursts of 1 to 256 beats and sizes of 1 to 8 bytes, partial strobes
included, and now and then a size above 8 bytes, a reserved burst type or a
locked burst. Every read beat and every response is checked against the copy.
Its traffic stays in DTCM from 0x8010_4000 (8 KiB) and in ITCM from
0x8000_8000 (32 KiB), where the programs keep nothing, and its random bursts
write ITCM only while the hart is in reset, because the model must know every
ITCM write ahead. Writes into ITCM while the hart runs come from the
``+dma_itcm_write`` schedule instead: each item copies words of the program
image in one INCR burst offered in a given cycle, with all strobes or the
ones the item gives, and the whole schedule goes to the model at its start,
which places every beat in its slot as *AXI4 slave port* gives it and
predicts the refetch. The response of each such burst must come after the
slot of its last beat and within one slot period. ``+dma_dtcm_write`` takes
the same items for DTCM, where the hart never waits for the slave. The
model is not told of those writes, so a program must not load the bytes they
write, and their responses are only checked to come. With either schedule
the random bursts keep to the read channel, since the write channel must be
free at the scheduled cycles. At the end it drains, reads the
``+dma_readback`` ranges back and prints a count of bursts by type and size.

Delayed lockstep
~~~~~~~~~~~~~~~~

``ams_tb_lockstep`` checks the lockstep ports in every cycle of every
program. It does not look into the lockstep unit. Instead it compares the two
harts itself, from their ports (``dut.u_core`` and
``dut.gen_lockstep.u_checker_core``), as the groups table of *Delayed
lockstep* in the interface page defines the compare: at the falling edge of
cycle ``t + 2`` it takes the main hart's compared outputs of cycle ``t`` and
the checker hart's of cycle ``t + 2``, masks the payloads by the main hart's
valid bits of cycle ``t``, and records the groups that differ. From that
compare and the rules for detection, clear, resets and self-test it works
out what ``lockstep_error_o``, ``lockstep_groups_o`` and
``lockstep_test_fail_o`` must be in each cycle, and any other value is an
error that names the cycle, the expected and the seen value. A difference
found in cycle ``t`` must therefore show in the groups at exactly ``t + 4``.

The first difference after the start, a clear or ``rst_ni`` opens an
episode, which is logged with its cycle and groups. A program without
``+lockstep_expect`` expects none, so in an ordinary run any difference of
the harts fails, and so does an error that our compare does not explain.
Every top-level program therefore runs with the error checked low. The
compare starts with the main hart's outputs of the cycle that begins at
edge 2 after the ``rst_ni`` release, as on the interface page.

The runs start from the simulator's random state for the whole of
``ams_top``, and the two harts get different values. A scratch run read
``x5`` and ``x31`` of both register files at 1 ns: with seed 1 ``x5`` held
46dab8ec in the main hart and 3bcbbc45 in the checker hart, with seed 2
e51850a9 and 2181a256. An unreset flop that reached a compared output before
it was written would show as a difference.

Fault runs flip one bit of one flop, with the sites of
``dv/tb/ams_tb_fault_sites.svh``: the register file, the IF1 fetch address,
the IF2, IF3, fetch queue, EX, MEM and WB registers, ``mstatus``, ``mepc``,
the pending BTIC fills, the BTIC entries, the interrupt controller's current
level, the FPU stage register, the stacking sequencer's doubleword index
(``stack_index``), and the first flop of the input delay line and of the main
side of the output delay line. The flip lands 2 ns after the rising edge of
its cycle, so the whole cycle sees it. The bound checkers of the disturbed
hart are killed just before its first flip, with ``$assertcontrol`` control
type 5 on its scope for assert directives only, so the cover points keep
counting. A kill, unlike a switch-off (control type 4, which these runs used
before stacking), also drops the attempts already under way. Without it an
attempt that began at a stacked take would go on and report the flipped frame
that ends early. Verilator applied a scoped ``$assertoff`` to every scope in
a small test, and a kill was not tried there, so the coverage runs of the
fault programs may run without any checkers from the fault on. A flip in the
main hart leaves the reference model behind, so such a run passes
``+lockstep_model_stops``, and from the fault on only the program's own end
in ``tohost`` is checked. A flip in the output delay line makes no hart
differ, so the program tells our compare which group of which main cycle the
compare will see (``+lockstep_compare_fault``), from the rule that the main
side has three flops.

The same testbench builds without the checker hart with the simulator's
parameter override ``-GLOCKSTEP=0`` on ``ams_tb``. There the error and the
groups must stay low, and ``lockstep_test_fail_o`` must be the test request
one cycle late.

It builds at the proof sizes too (``-GBTIC_ENTRIES=4 -GFETCH_QUEUE_DEPTH=2
-GNUM_IRQ=8``). With a queue of two packets, issue can come later than
*Timing* gives, so these runs pass ``+no_cycle_check``. Every commit's values
are still compared with the model, and only its cycle is not. The three
``small_queue_*`` timing programs, whose streams of 32-bit instructions are
what a short queue cannot keep up with, run this way with and without the
checker hart (``SMALL_SIZE_PROGRAMS`` in ``dv/tb/tb.mk``, results
``NAME_proof_sizes`` and ``NAME_proof_sizes_lockstep0``). At the default
sizes they are ordinary timing programs with their cycles checked.

Run options
~~~~~~~~~~~

==================================  ===================================================
plusarg                             effect
==================================  ===================================================
``+hex=PATH``                       program image (required)
``+boot_addr=A``                    ``boot_addr_i`` and the model's boot address,
                                    hexadecimal, 8000_0000 by default
``+hart_id=N``                      ``hart_id_i``, hexadecimal, 0 by default
``+max_cycles=N``                   watchdog, 300,000 cycles by default
``+max_errors=N``                   errors before the run stops, 10 by default
``+end_halted``                     end the run when the ``+dbg`` script is done,
                                    with the hart halted, instead of at ``tohost``
``+min_traps=N``                    fail unless at least ``N`` traps were compared
                                    with the model
``+dbg_block_delay=N``              the debug module sees the request block ``N``
                                    cycles late; only the check
                                    ``tb_catches_debug_drop`` uses it
``+init_wait=N``                    cycles from the ``rst_ni`` release to the program
                                    load, 4096 + 64 by default
``+flip=A:B[,A:B...]``              invert bit ``B`` (0 to 71) of the TCM word holding
                                    byte address ``A``
``+double=A[,A...]``                invert two data bits of the byte at ``A`` and mark
                                    the word uncorrectable in the model
``+core_reset_at=N``                assert ``core_rst_ni`` alone ``N`` cycles after the
                                    hart's reset release, for ``+core_reset_len``
                                    cycles (4); the program reruns from the TCM
                                    contents and a fresh model follows it
``+core_reset_more=N[,N...]``       one more core reset in each rerun, at cycle ``N`` of
                                    that rerun counted as for ``+core_reset_at``
``+held_slot_irq=C``                check the grant cycle of the first
                                    ``+dma_itcm_write`` item against the entry of the
                                    line change in cycle ``C`` (see *Core reset block*)
``+core_reset_ecc=K``               require a corrected report from a load of a
                                    ``+flip`` word in the first blocked cycle plus
                                    ``K``, and check its capture and scrub (see *Core
                                    reset block*)
``+sys_reset_at=N``                 assert ``rst_ni`` alone at that point, for
                                    ``+sys_reset_len`` cycles (4); the core reset is
                                    then asserted too, the initializer runs, the
                                    program is loaded again and the hart restarts
``+preload``                        release the hart together with ``rst_ni`` and write
                                    the image again at every falling edge until the
                                    first commit, so the first fetch comes right
                                    behind the initializer (no ``+flip``, ``+double``,
                                    ``+dma_boot``, ``+dma_hold``, ``+slot_phase`` or
                                    ``+core_reset_at`` with it)
``+start_offset=N``                 require cycle 0 to lie ``N`` cycles after the first
                                    edge that sees the core reset release
``+slot_phase=N``                   start the hart when the slot counter will read
                                    ``N`` in cycle 0; ``random`` picks it from the seed
``+irq=C:S:L[,...]``                interrupt line changes (see *Interrupt lines*)
``+irq_on``                         the controller in the model without a schedule,
                                    which is the default anyway
``+irq_off``                        the model without the controller
``+irq_hold=S[,...]``               lines high through every core reset (see
                                    *Interrupt lines*)
``+dma_boot``                       load the image through the slave port
``+dma_early``                      offer DMA bursts from the ``rst_ni`` release on, so
                                    they must wait for the initializer
``+dma_hold=N``                     run DMA traffic, ITCM writes included, for ``N``
                                    cycles while the hart is held in reset
``+dma_traffic``                    random DMA traffic while the program runs
``+dma_delay=N``                    up to ``N`` random cycles before each address and
                                    data handshake (0 by default)
``+dma_ready=P``                    ``bready`` and ``rready`` high in ``P`` percent of
                                    the cycles (70 by default)
``+dma_decerr``                     some bursts go outside the TCMs and must get DECERR
``+dma_double=N``                   double errors in ``N`` words of the DMA regions,
                                    which answer SLVERR until a full write
``+dma_single=N``                   single errors in ``N`` words of the DMA regions,
                                    which are corrected
``+dma_readback=A:N[,...]``         read ``N`` words from ``A`` through the slave port
                                    at the end and check them
``+dma_merge=A``                    partial single-beat writes into the word at ``A``,
                                    each with a bound on its response time
``+dma_merge_lanes=M``              the byte lanes they may write, hexadecimal (F0)
``+dma_overlap``                    read bursts over the words of the open write burst,
                                    where either order is accepted
``+dma_dtcm_base=A``                start of the DMA region in DTCM, hexadecimal
                                    (8010_4000 by default)
``+dma_dtcm_bytes=N``               its size, hexadecimal (2000)
``+dma_itcm_base=A``                start of the DMA region in ITCM (8000_8000)
``+dma_itcm_bytes=N``               its size (8000)
``+dma_itcm_write=C:D:S:N``         a burst offered in cycle ``C`` that writes ``N`` words of
                                    the image at ``S`` to ITCM at ``D``, with a fifth field
                                    ``:STRB`` for the strobes of every beat, several items
                                    separated by commas; the model is told of them
``+dma_dtcm_write=C:D:S:N[:STRB]``  the same items for DTCM at ``D``; the model is not
                                    told of them, so the program must not load the
                                    bytes they write (see *DMA master*)
``+dma_itcm_write_running``         ITCM writes while the hart runs. The model does not
                                    know of them, so commits must move; only the check
                                    ``tb_catches_dma_interference`` uses it
``+no_check_memory``                no compare of both TCMs at the end
``+no_cycle_check``                 compare every commit's values but not its cycle
                                    with the model; refused on a build with the
                                    default fetch queue depth
``+periph_latency=N``               cycles from a bus address to its response (2)
``+periph_mem=B:L``                 peripheral memory from ``B`` to ``L`` (hexadecimal)
``+periph_slverr=B:L``              addresses that answer SLVERR
``+periph_decerr=B:L``              addresses that answer DECERR inside the memory
``+periph_off``                     the model leaves the master port out
``+force_valid_in_reset``           force ``awvalid``, ``wvalid`` and ``arvalid`` high for
                                    a cycle each early in every ``rst_ni`` period; only
                                    the check ``tb_catches_valid_in_reset`` uses it
``+dump=A:N[,...]``                 print ``N`` words from address ``A`` at the end
``+trace``                          print every commit
``+lockstep_fault=S:H:B:C,...``     invert bit ``B`` of fault site ``S`` in hart ``H``
                                    (0 main, 1 checker) in cycle ``C``; a cycle is
                                    written ``C`` in the first run or ``R.C`` after
                                    ``R`` restarts
``+lockstep_expect=G,...``          the groups of the first difference of each
                                    episode, in hexadecimal, ``any`` for an episode
                                    whose groups are left to our compare, or
                                    ``none``; without it no difference may occur
``+lockstep_clear=C,...``           raise ``lockstep_clear_i`` for cycle ``C``
``+lockstep_test=C:N,...``          raise ``lockstep_test_i`` for ``N`` cycles from
                                    cycle ``C``
``+lockstep_model_stops``           end the commit check at the first fault
``+lockstep_compare_fault=G:C``     the compare sees the main hart's outputs of cycle
                                    ``C`` differ in groups ``G``
``+lockstep_latency=N``             detection latency of our model (4), changed only
                                    by the checks that must fail
``+lockstep_ignore=G``              groups left out of our compare, for the checks
                                    that must fail and for a difference that the
                                    checker side's block hides, which our compare
                                    does not model
==================================  ===================================================

A program's source can carry its own options. A line containing
``tb-args:`` adds plusargs, where ``@symbol`` stands for the symbol's address
in the linked program, and a line containing ``tb-seeds:`` lists the simulator
seeds to run (1 by default).

Programs
--------

Programs are built by ``dv/sw/sw.mk`` with the start-up code, which sets every
register, a stack and a default trap handler, then calls ``main``. Code and
read-only data sit in ITCM at 0x8000_0000, data, stack and ``tohost`` in DTCM.
The timing programs bracket the code under test with two ``csrr mcycle``. The
first issues alone in cycle ``c0``, the code starts in ``c0 + 1`` and the
second ``csrr`` issues in ``c1``, so the difference of the two reads is
``c1 - c0``, which each program compares with the figure worked out from
*Timing* by hand.

Timing programs (``dv/tests/cases/timing/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================================  =========================================================
program                            what it shows
=================================  =========================================================
``alu_pairs``                      pairs of independent operations; the splits for a read
                                   or write of slot A's destination, two memory ops, two
                                   multiplies, two branches; ``x0`` blocks nothing; CSR,
                                   ``fence`` and ``wfi`` issue alone, and ``wfi`` with a
                                   source pending commits in its own WB cycle and
                                   refetches; ``jal`` in slot B
``use_latency``                    ALU 0, load 1, multiply 2, CSR read 2, link 0, store data
                                   and addresses as readers
``divide``                         18 cycles for divide and remainder, nothing issues
                                   meanwhile, divide by zero and overflow take as long
``store_rule``                     no load or store in the cycle after a store, in either
                                   slot and for either TCM
``itcm_freeze``                    ITCM load freezes ``c + 2``, store ``c + 2`` and
                                   ``c + 3``, DTCM accesses freeze nothing
``branches``                       ``jal`` and ``c.j`` 2, backward taken 2, forward taken and
                                   backward not taken 4, every ``jalr`` form 4, correctly
                                   predicted forward branches free, the loop of *Timing*
``target_offsets``                 ``jal``, mispredict, ``jalr``, backward taken and
                                   fall-through to targets at offsets 0, 2, 4 and 6,
                                   including a 32-bit first instruction across two packets
``small_queue_straight``           runs of five, eight and sixteen 32-bit ``addi`` from
                                   byte 2 and byte 6, which issue two a cycle
``small_queue_loop``               a loop of three 32-bit instructions with its head at
                                   byte 6, entered by a jump and by falling through
``small_queue_li``                 thirty ``li`` of 32-bit constants (``lui`` and
                                   ``addi``) from byte 0 and from byte 2
``traps``                          every exception cause with its ``mtval``, the handler
                                   four cycles after WB, ``mret`` the same, a freeze after
                                   the trap dropped
``fence_i``                        ``fence.i`` refetches, ``fence`` does not, code patched
                                   by a store runs after ``fence.i``
``csr_refetch``                    which CSR writes refetch (a register operand of zero
                                   counts as a write); ``mcycle``, ``minstret`` and
                                   ``mcountinhibit`` read and write rules
``divide_then_itcm_loads``         ITCM table loads behind a divide keep their cost
``itcm_access_then_transfer``      ITCM load before a ``jal`` or a taken branch, ITCM store
                                   paired with a ``jalr`` and a mispredicted branch, and
                                   accesses killed by an older mispredict in their group
``store_next_to_trap``             a store in MEM does not write when an older instruction
                                   traps, and writes when it is the older
``dtcm_first_store``               first byte, halfword and word stores all over DTCM from
                                   a random start, on four seeds
``ecc_fetched_not_executed``       double-bit ITCM errors in packets that are read but not
                                   executed cause no trap
``ecc_fetched_and_executed``       a double-bit error in an executed packet traps with
                                   ``mtval`` at the instruction, or at ``pc + 2`` when only
                                   its upper half lies in the bad packet
``ecc_fetch_corrected``            single-bit errors in data and check bits of executed
                                   packets cost nothing
``ecc_dtcm_scrub``                 single and double DTCM errors under loads and stores: the
                                   capture, its syndrome, overflow and clear, the corrected
                                   count with a write and an inhibit, and a second load that
                                   the scrub keeps quiet, or that counts again when it reads
                                   before the scrub
``ecc_dtcm_scrub_slot``            the same in slot mode at random phases, where a slot
                                   cycle leaves DTCM to the scrubber
``ecc_itcm_data``                  single and double errors in ITCM data words under loads
                                   and stores
``ecc_slave_read``                 a corrected DTCM and ITCM word that only the slave port
                                   reads, after the program, is scrubbed
``ecc_slots``, ``ecc_slots_slot``  ``mhpmcounter6`` counts the slots of full and partial
                                   ITCM writes, in strict and slot mode, written and
                                   inhibited
=================================  =========================================================

Reset programs (``dv/tests/cases/reset/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of them fills, sums and checks a DTCM and an ITCM buffer a few times. It
reads nothing that it has not written in the same run, so a rerun on the TCM
contents that the first run left behind must match a freshly started model.

==============================  ============================================================
program                         what it shows
==============================  ============================================================
``core_reset_early``            a one-cycle core reset while the first packets are fetched
``core_reset_mid_program``      a core reset in the middle of the program, on two seeds
``core_reset_long``             a core reset held for 50 cycles in the store loop
``system_reset_mid_program``    ``rst_ni`` alone in the middle of the program, then a
                                full restart with the initializer, on two seeds
``system_reset_first_fetch``    the hart leaves reset with ``rst_ni``, so its first fetch
                                follows the initializer at once, at power-up and after a
                                system reset in the middle of the program
``system_reset_during_init``    ``rst_ni`` while the initializer runs, which starts over
``hart_start_offset``           cycle 0 begins at the fourth rising edge counted from the
                                first one that samples ``core_rst_ni`` high, three
                                testbench cycles after the release
``hart_id``                     ``hart_id_i`` is sampled at the hart start and again after a
                                core reset
``core_reset_irq_held``         two interrupt lines held high through a core reset are
                                pending level sources from cycle 1, the one switched to edge
                                mode waits for a new rise, and the rerun finds both high again
``boot_addr_outside``           ``boot_addr_i`` at 0x0000_0100 faults on the first
                                instruction in cycle 6, and the hart then faults at
                                ``mtvec`` = 0 every seven cycles
``boot_addr_odd``               the same for 0x8000_0101, with ``mtval`` 0x8000_0101 and
                                ``mepc`` 0x8000_0100, while the ``c.li`` and ``wfi`` at
                                0x8000_0100 never run
``boot_addr_odd_outside``       the same for 0x0000_0101
``boot_addr_odd_halt``          0x8000_0101 with a halt request held through a core
                                reset: ``dpc`` reads 0x8000_0100, and a step from it runs
                                the ``c.li`` without a fault
==============================  ============================================================

The three boot programs are linked without the start-up code, which the
hart never reaches, so that their code sits at 0x8000_0100. Their debug
script halts the hart in cycle 9, reads ``mcause``, ``mtval``, ``mepc`` and
``dpc``, resumes, and after five more faults halts it and reads them again.
The run ends there with ``+end_halted``, with six traps compared. These
three and ``boot_addr_odd_halt`` also run without the checker hart.

Core reset block
~~~~~~~~~~~~~~~~

``ams_tb_core_reset`` keeps its own copy of the core reset's two-flop
synchronizer. The first blocked cycle is the one that begins at the second
rising edge that samples ``core_rst_ni`` low, and the block ends with the
hart reset at the third edge that samples it high again. In every blocked
cycle of every run it checks that ``sleep_o``, ``dbg_halted_o``,
``dbg_reg_done_o`` and ``dbg_reg_error_o`` are low, ``dbg_reg_rdata_o`` is
zero and ``dbg_havereset_o`` is high, and from the second blocked cycle on
that ``ecc_uncorrectable_o`` is low. In runs that plan no lockstep difference
(no fault, no injected difference, no self-test, no expected episode) it
also checks that ``lockstep_error_o`` does not rise from the first blocked
cycle to 16 cycles after the block ends.

For a held slot it predicts the grant from the rules alone. The entry of a
line change in cycle ``x`` is taken in ``x + 4`` and holds slots up to
``x + 11``. The write waits from two cycles after it is offered, and its
slot is due at the counter's next 15, which the testbench knows from the
edges since the ``rst_ni`` release. A slot due inside the entry is owed and
taken in ``x + 12``, or in the first blocked cycle when that comes after the
due slot and before ``x + 12``. When the block comes first, the write takes
the due slot itself. The RAM takes a write at the edge that ends its grant
cycle, so the testbench reads the word by backdoor every cycle and takes the
first cycle that shows the new word, less one, as the grant. The B response
must come after the grant. The specification gives no exact delay for it,
so the log only prints it.

For ECC reports it records every corrected report on the main hart's four
report outputs in the first run. A report before the first blocked cycle is
captured and scrubbed, and one from that cycle on is dropped. At the release
each flipped word must hold clean check bits exactly when a report of it was
kept, and the rerun's first reads of ``mitcmerr`` and ``mdtcmerr`` must show
the first kept report of their TCM, or zero. The model cannot follow the
captures across a core reset, which is why the testbench checks them.

==============================  ============================================================
program                         what it shows
==============================  ============================================================
``core_reset_block_slot_N``     slot mode, the entry of a line change in cycle 312 (take in
                                316) holding the slot of 319 that a waiting slave ITCM
                                write needs, and a core reset whose first blocked cycle is
                                ``N``: 314 and 318 (write in 319), 319 (write in 319),
                                320 and 323 (write in the blocked cycle), 324 (write in
                                324, the owed slot's own cycle)
``core_reset_block_ecc_K``      one load of a word with a flipped bit, whose corrected
                                report falls in cycle 61. ``dtcm_dropped`` and
                                ``itcm_dropped`` block from 61, so nothing is captured or
                                scrubbed. ``dtcm_kept`` and ``itcm_kept`` block from 62,
                                ``dtcm_early`` from 63, and the report is captured and
                                scrubbed.
``core_reset_block_work``       16 core resets against the store and load loop, in cycles
                                700 to 715 of successive reruns
``core_reset_block_irq``        16 core resets from cycle 300 to 315 of successive reruns,
                                through the interrupt entry and handler of
                                ``irq_core_reset_entry``
``core_reset_block_dma``        16 core resets from cycle 1500 to 1515 of successive reruns
                                under DMA bursts in slot mode, on two seeds
==============================  ============================================================

After a core reset the hart fetches in cycle 0, one edge after its reset is
released inside the reset control, and with ``+preload`` it does so in the
first cycle after the initializer. These
are the accesses right behind each reset. With ``+preload`` the testbench
prints where cycle 0 fell (4098 cycles after the ``rst_ni`` release with the
design today).

Peripheral bus
~~~~~~~~~~~~~~

The responder ``ams_tb_axi_responder`` on the master port takes one access
at a time. All its ready signals are high while it is idle, so an address
is taken in the cycle it is presented, and the response is valid ``N``
cycles later (``+periph_latency``). A write needs its address and data in
the same cycle, as the master presents them. Addresses in the SLVERR range
answer SLVERR, then those in the DECERR range DECERR, then those in the
memory range OKAY, and everything else DECERR. The memory holds words and
starts at zero. Without plusargs no memory exists, so every peripheral
access faults as before, only later.

The model is given the same setup with ``ams_model_set_bus`` and, after a
core reset, everything the memory holds. It predicts every access in order,
and the testbench compares each access that the responder completes with the
next prediction: read or write, address, size, ``prot``, strobes and data of a
write, the response, the cycle in which the address was taken and the cycle
of the response. The responder itself checks the rules of the master port:
ID 0, a single beat of INCR, a size of at most 4 bytes aligned to the address,
``lock`` and ``cache`` 0, ``prot`` bits 2 and 1 clear, strobes that match the
size and address, ``wlast`` set, an address in peripheral space, at most one
access open and none taken while the core reset blocks the hart's requests.
It also requires ``awvalid``, ``wvalid`` and ``arvalid`` to be 0 at every
clock edge that sees ``rst_ni`` asserted, so every run checks them at its
start, and every program with ``+sys_reset_at`` checks them again in the
middle.
An access that a core reset cut off completes on the bus, and its response
is dropped: it is left out of the compare with a note. At the end no access
may be open, and every prediction must have met its access.

Peripheral programs (``dv/tests/cases/periph/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============================  ============================================================
program                         what it shows
==============================  ============================================================
``periph_lat1``, ``_lat3``,     loads and stores of every size and sign, byte and halfword
``_lat9``                       lanes, compressed forms, a load to ``x0``, and the cost of
                                an access with latency 1, 3 and 9: ``N`` cycles more than
                                a DTCM access, alone, in a pair, back to back, with DTCM
                                accesses behind it and with transfers whose release counts
                                the frozen cycles
``periph_errors``               SLVERR and DECERR on loads and stores of every size, no
                                register written, a younger DTCM load or store that does
                                nothing, the pair partners, the handler four cycles after
                                the response
``periph_misaligned``           misaligned accesses trap at once and never go out
``periph_umode``                ``prot[0]`` in U-mode, in M-mode and under MPRV
``periph_irq``                  an interrupt due in the access's WB cycle, in the middle,
                                in the last cycle before the response and in the response
                                cycle is taken in the response cycle, with the partners
                                committed
``periph_irq_error``            an interrupt meets a SLVERR load, which goes out again
                                after the handler and then traps
``periph_wrong_path``           no access goes out behind a mispredict, a ``jalr``, a trap
                                or a faulting access
``periph_core_reset_store``     a core reset while a store waits, so the rerun finds the
                                word written
``periph_core_reset_load``      a core reset while a load waits, whose response is dropped
``periph_slot_mode``            slot mode with loads and stores whose slots fall before WB,
                                in the first WB cycle, in the wait and after the
                                response, a load paired behind an ALU instruction, a
                                SLVERR fault a pass and interrupts due during waits, at
                                four phases of the slot counter
==============================  ============================================================

The random programs ``random_periph_3``, ``_6``, ``_9`` and ``_12`` mix
peripheral loads and stores into the random code, with a latency of 1 to 8
cycles from the seed, and ``random_periph_fault_5`` and ``_10`` add SLVERR,
DECERR and misaligned ones. ``tb_catches_bus_latency`` tells the model one
cycle more than the responder's latency and must see the responses come
early. ``tb_catches_valid_in_reset`` runs ``system_reset_mid_program`` with
each master valid forced high for one cycle in both of its ``rst_ni``
periods, and must see all six reported.

FOC step (``dv/tests/cases/foc/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A field-oriented control step in Q15: Clarke, Park with an interpolated sine
table in DTCM, two PI controllers with saturation, inverse Park and
space-vector PWM with sector number and min-max injection. ``foc.c`` runs 16
steps on fixed inputs and compares each output with a header that the make
target writes by running the same C code built for the host. It is built with
``-O2 -march=rv32imc -mabi=ilp32`` and reads ``mcycle`` and ``minstret``
around every step, and ``mhpmcounter3`` and ``mhpmcounter4`` just outside
them. The instructions counted are those of the step (the
``minstret`` read that opens the window is taken off), and the cycles run from
the opening ``mcycle`` read to the closing one.

Coding rules for the FOC step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every branch in the step costs what the static rule of ``doc/timing.rst``
says, so we write the step for that rule, as firmware for this hart would be
written. The algorithm, the Q formats and every output are those of the plain
version, and only the code shape changes.

* The common case falls through. A limit is rarely reached, so each group
  (the two integrals and the two voltages, then the three duties) is checked
  by one sign test behind ``__builtin_expect``. The value
  ``(v + limit) | (limit - v)``, ORed over the group, is negative when any
  value is out of range. The
  limited case lies out of line after the return, redoes the group with every
  limit applied and stores its values again.
* No branch sits inside a group, so the compiler can interleave the d and q
  loops. Minimum and maximum (the min-max injection, and the limits on the
  out-of-line path) are branch-free, from the sign of a difference.
* Helpers are ``static inline``, so the return is the only ``jalr`` in the
  step.
* The sine table repeats a quarter turn and one more point past its end, so
  the sine, the cosine and both interpolation points are four loads at fixed
  offsets from one address, with no index wrapped.
* The pointer arguments are ``restrict``, so loads and stores of different
  structures may pass each other.

With the fixed inputs the q loop reaches its limit in the last three steps,
which therefore run the out-of-line path and take about 30 cycles more.
The duties never reach 0 or 2000 with these gains and limits.

FOC step in a stacked handler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``foc_stack.c`` runs the same 16 steps in the current-loop interrupt handler
with register stacking on. Source 5 (priority 6) rises every 800 cycles from
cycle 11,000, and the thread waits for each request in ``wfi`` with fourteen
caller-saved registers (t0 to t5 and a0 to a7) holding known values. The
frame holds every register that C lets a function clobber, so the entry is
just ``csrr a0, mcycle``, a call of the C handler and the ``mret``. The
handler runs the step and compares its outputs with the host-built header,
as ``foc.c`` does. After each return the thread reads ``mcycle`` and counts
the held registers that changed. The program fails on a wrong output, on a
changed register, and on a step that is not done and returned 20 cycles
before the next request.

``foc_stack_off.c`` is the same program with stacking off, where the
compiler's ``interrupt("machine")`` attribute saves and restores the
registers instead. Both leave their figures in ``foc_stack_measure`` for the
testbench's ``+dump``: the least and most cycles from cycle 0 of the request
to the handler's first ``mcycle`` read, the same from its last read to the
thread's first read after the ``mret``, and the cycles spent in the handler.
Both are built with ``-march=rv32imc_zicsr`` and run in ``test-top``, and
``make ipc`` prints their figures side by side.

ISA and BTIC programs (``dv/tests/cases/isa/``, ``dv/tests/cases/btic/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ISA programs check one area each by their own results: ALU, branches,
loads and stores, multiply and divide, compressed forms, exceptions, U-mode,
misaligned and out-of-map accesses, data ECC, counters, self-modifying code,
slot mode and the CSR rules. ``csr_rules`` also reads and writes the interrupt
controller's registers, checks that the numbers between them are illegal, and
runs a ``wfi`` with a source pending. The BTIC programs make the table hit,
miss, refill, lock and flush, ``btic_tag_read`` reads its entries back through
``mbtictag``, and the commit check holds every transfer to its cost. The
short-fill programs cut fills short with a branch, a ``jalr`` and an
exception in the target's first 16 bytes (``btic_short_fill``), with a flush
by the target itself (``btic_short_fill_flush``, which reads every entry back),
and with an interrupt taken from one cycle before the transfer's WB cycle to
two cycles after its target issues (``btic_short_fill_irq``), and then check
that the next calls hit or miss as the rule of *Timing* says. They run on the model alone (``make model-isa``, ``make model-btic``),
on QEMU (``make qemu-check``) and in the testbench.

DMA programs (``dv/tests/cases/dma/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each runs a store and load loop over a DTCM word buffer, a DTCM byte buffer
and an ITCM buffer, with a table in ITCM, and checks the sums, while the DMA
master works in its own regions.

==========================  ================================================================
program                     what it shows
==========================  ================================================================
``dma_boot``                the image loaded through the slave port, the buffer read back
``dma_hart_in_reset``       traffic with ITCM writes, errors and DECERR bursts while the hart
                            is in reset, then the program under traffic
``dma_strict``              strict mode under traffic with delays, DECERR bursts and single
                            and double errors, on three seeds; no commit moves
``dma_strict_busy``         strict mode with the slave port asking in every cycle it can
``dma_slot_mode``           slot mode switched on and off under traffic, at random phases
``dma_merge``               partial beats into a word that the hart stores to in slot mode,
                            each answered within the bound of the slot rule
``dma_overlap``             read bursts over the open write burst, either order accepted
``dma_core_reset``          a core reset in the middle of bursts, after which new bursts
                            start in the first cycle after the release
``dma_core_reset_long``     a long core reset, in which the open bursts finish
``dma_system_reset``        ``rst_ni`` in the middle of bursts, with bursts offered from the
                            release on
``dma_itcm_patch``          a function rewritten while the hart keeps calling it, which then
                            returns the new value, in strict mode
``dma_itcm_btic_lock``      the loop head of a locked BTIC entry rewritten during the loop:
                            the entry refills at the next miss and the rest of the loop runs
                            the new code
``dma_itcm_irq``,           writes whose slots fall at every distance from an interrupt
``dma_itcm_irq_slot``       take, held to the end of the entry or before it, and during
                            tail chains, in strict and in slot mode
``dma_itcm_work``,          writes beside ``fence.i``, beside pending fills of a chain of
``dma_itcm_work_slot``      jumps, during divides, and a four-word burst across commits
                            whose words are loaded while they change, under random read
                            bursts
``dma_itcm_periph``         writes during peripheral waits, in strict and slot mode, whose
                            refetch leaves after the access commits
``dma_itcm_periph_btic``    writes during the wait of a peripheral load with a missing
                            ``jal`` paired behind it, whose fill the flush drops: the next
                            call misses and the next fill takes the victim the ``jal``
                            would have taken, in strict and slot mode
``dma_itcm_periph_hit``     a ``jal`` behind a peripheral load and a backward branch behind
                            a peripheral store, both paired and both hitting the BTIC,
                            with a write whose slot falls in the access's wait after the
                            hit. The pair commits after the response and counts a miss in
                            ``mhpmcounter3``, no entry is valid after it and the next call
                            misses, in strict and slot mode on four seeds at random phases
``dma_itcm_partial``        partial-strobe writes, whose read slot freezes and flushes
                            nothing, into a function the hart keeps calling and into a word
                            with a double error, which is refused after its read
``dma_itcm_wfi``            a take that ends a waiting ``wfi`` in the slot of a slave write
                            into ITCM (full beats, a partial beat's write slot and its read
                            slot in strict mode, full beats in slot mode) commits the
                            ``wfi`` there and moves the slot to ``w+8``, on four seeds at
                            random phases
``dma_itcm_irqcsr``,        a write to ``mirqthresh`` or ``mirqen`` in WB from two cycles
``dma_itcm_irqcsr_slot``    before a write's slot to two after it, with a higher source
                            requested from the cycle after the slot. A write that sits in WB
                            in the slot is dropped by the refetch and keeps the take out of
                            the next cycle, in strict and in slot mode
==========================  ================================================================

In ``dma_itcm_periph_hit`` the transfer hit the BTIC at the lookup, but
*Timing* looks the target up at the commit, which comes after the write's
flush, so the model counts a miss in ``mhpmcounter3`` and the design counts
one too (a hit that commits with ``refetch_after_i``). That the case is
reached was checked once, with a trace of the issue slots offered by fetch
with their ``btic_hit`` bit, of the BTIC's slave flush and of the master
port's valids. On all four seeds, in each of the 12 passes, the transfer
issued paired behind the access with ``btic_hit`` set, the flush fell
between the access going out and its response, and both instructions
committed together after it.

Three runs check that the checks themselves can fail: ``tb_catches_hidden_error``
(two bits flipped behind the model's back must give a mismatch),
``tb_catches_dma_interference`` (slave ITCM writes while the hart runs must
move a commit) and ``tb_catches_dma_data_error`` (a double error hidden from
the DMA master's copy must give a wrong response). ``foc_dma_boot`` and
``loadstore_dma_boot`` boot the two programs with initialized DTCM data
through the slave port.

Interrupt programs (``dv/tests/cases/irq/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each program carries its line schedule on its ``tb-args`` line and logs what
its handlers see (``mcycle`` at the first instruction, ``mirqid``,
``mirqlevel``, ``mcause``, ``mepc``), which the thread checks at the end.
``irq.h`` has the CSR numbers and the constants of the entry: a line changed
after the edge that begins cycle ``C`` is taken at WB in ``C + 4``, and a
``csrr mcycle`` as the handler's first instruction reads ``C + 14``. The
model runs them alone with ``make model-irq``.

========================  ==================================================================
program                   what it shows
========================  ==================================================================
``irq_latency``           10 cycles from cycle 0 to the handler in EX, with the handler at
                          every halfword offset of a fetch packet
``irq_edge_level``        level and edge pending bits, write 1 to clear
``irq_enable_write``      the take one cycle after MIE or MEIE is set, and three cycles
                          after a controller CSR write
``irq_priority``          priority, ties to the lowest number and the threshold
``irq_nesting``           preemption by a higher priority with ``mirqlevel`` saved and
                          restored, then a chain at the same priority
``irq_chain``             tail chains seven cycles after the ``mret``, and sources that
                          arrive just before or with it
``irq_exception``         the take wins over an exception in WB, the older instruction of
                          the pair commits, and an ``mret`` with interrupts disabled does
                          not chain
``irq_ecall_level``       an ``ecall`` in a handler saves the handler's level (``mirqlevel``
                          0x55 at priority 5) and the ecall handler's ``mret`` restores it;
                          a handler that does not write it back leaves the thread at its
                          level
``irq_mispredict``        the take wins over a mispredict redirect in the same cycle
``irq_divide``            a take abandons a running divide, which runs again
``irq_mip``               ``mip.MEIP`` shows the request with both enables clear, follows
                          the threshold and the level, and is clear in the handler
``irq_wfi``               ``wfi`` waits for an enabled pending source of any priority,
                          with and without MIE, and does not wait when one is pending
``irq_wfi_slot``          ``wfi`` in slot mode: a wake in a slot cycle commits the ``wfi``
                          one cycle later, a take from a waiting ``wfi`` holds the slot
                          off, both at every phase of the slot counter
``irq_vector_double``     a double error in a vector table entry gives an instruction
                          access fault with the entry's address
``irq_slot_hold``         slot mode during 16 entries and 16 chains that put the take and
                          the ``mret`` at every phase of the slot counter, on four seeds at
                          random phases and with DMA traffic in the slots; the handler
                          reads ``mcycle`` 14 or 15 cycles after the line change
``irq_dma_strict``        entries and chains under DMA traffic in strict mode with errors
                          and DECERR bursts, on three seeds; every entry reads ``mcycle``
                          exactly 14 cycles after its line change
========================  ==================================================================

PMP programs (``dv/tests/cases/pmp/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pmp_data``, ``pmp_exec``, ``pmp_lock``, ``pmp_misaligned`` and
``pmp_mprv`` set PMP entries and run U-mode and M-mode code against them,
checking their own traps and memory contents. *PMP check* describes what each
covers. The model applies the same rules, so every refused access is also
checked as a trap at its cycle. ``make model-pmp`` runs them on the model
alone, and ``make qemu-check`` compares all but ``pmp_misaligned`` with QEMU
(see *QEMU cross-check* below).

Lockstep programs (``dv/tests/cases/lockstep/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most fault programs hold a value in a register, wait in a short loop while
the fault lands, and then use the register in one way, so that the first
differing output and its group follow from the program. Bit ``32 (n - 1) +
k`` of the register-file site is bit ``k`` of ``xn`` (bit 644 is bit 4 of
``s5``). Where the layout of a flop is the design's own (the pipeline
registers and the BTIC), the bit was picked from a few tried for one that
reaches an output, and the episode takes whatever groups our compare finds.
The delay-line bits were found by matching the flop against the hart's port
one cycle earlier in a scratch run: bit 230 of the input line carries bit 0
of the DTCM read data, and bit 739 of the main output line
``regfile_we_o[0]``.

==================================  ========================  ======  ==============================================
program                             fault (site, hart, bit)   first   what it shows
                                                              groups
==================================  ========================  ======  ==============================================
``lockstep_regfile_checker``        register file, 1, 644     80      ``s5`` written back after the flip shows at
                                                                      the write port, at ``t + 4``
``lockstep_regfile_main``           register file, 0, 644     80      the same in the main hart, with the model
                                                                      stopped at the fault
``lockstep_regfile_overwritten``    register file, 0 and 1,   none    ``s7`` written before it is read: no error
                                    713
``lockstep_fetch_address``          IF1 address, 1, 6         01      the next fetch goes to another packet
``lockstep_pipeline_if2``           IF2, 1, 0                 any     a pipeline register of each stage, with
``lockstep_pipeline_if3``           IF3, 1, 69                        straight-line ALU code filling every stage
``lockstep_pipeline_queue``         fetch queue, 1, 1
``lockstep_pipeline_ex``            EX, 1, 547
``lockstep_pipeline_mem``           MEM, 1, 681
``lockstep_pipeline_wb``            WB, 1, 681
``lockstep_csr_mstatus``            ``mstatus``, 1, 3 (MIE)   80      no interrupt is enabled, so only ``csrr``
                                                                      shows it
``lockstep_csr_mepc``               ``mepc``, 1, 8            80      read back by ``csrr``
``lockstep_btic_fill``              BTIC fill, 1, 216         any     a pending fill between a loop head's miss
                                                                      and its install
``lockstep_btic_locked``            BTIC entry, 1, 1000       any     entry 5, locked for a loop head, while the
                                                                      loop hits it
``lockstep_irq_level``              current level, 1, 3       40      the checker hart stays in ``wfi`` when
                                                                      source 1 at priority 5 wakes the main hart
``lockstep_input_delay``            input line, 1, 230        08      the checker hart corrects the flipped load
                                                                      data, so only its ECC report differs
``lockstep_output_delay``           main output line, 739     80      the harts agree, the compare alone sees the
                                                                      write enable of cycle 149, error in 153
``lockstep_itcm_store``             register file, 1, 644     02      the flipped ``s5`` stored to ITCM
``lockstep_dtcm_store``             register file, 1, 644     04      stored to DTCM
``lockstep_periph_store``           register file, 1, 644     10      stored on the peripheral bus
``lockstep_debug_read``             register file, 1, 644     20      read through the debug port while halted
``lockstep_stack_frame``            ``stack_index``, 1, 0     04      the checker hart, two cycles behind, sends
                                                                      another doubleword of the frame in cycle 309,
                                                                      so its DTCM request differs first, and the
                                                                      main hart returns with every register intact
==================================  ========================  ======  ==============================================

The other programs drive the clear and the self-test:

=================================  ==================================================================
program                            what it shows
=================================  ==================================================================
``lockstep_self_test``             the safety controller's procedure: 352 cycles of test, two cycles
                                   later the error and every group high with no failure, then a
                                   clear; on the build without the checker hart the failure follows
                                   the request one cycle late
``lockstep_test_clear``            a clear during a test is undone by the test compare of the same
                                   edge
``lockstep_test_short``            a 100-cycle test fails at ``e + 2``, a clear leaves the failure,
                                   and the next full test lowers it and passes
``lockstep_test_difference``       a difference in the middle of a test, which sets every group like
                                   the test itself, and a clear after it
``lockstep_core_reset_clear``      a fault, a core reset with the error set, a clear, and the same
                                   fault in the rerun caught again at ``t + 4``
``lockstep_system_reset``          ``rst_ni`` with the error set clears it, and the rerun stays clean
``lockstep_clear_meets``           a clear at the edge at which a new difference sets its group: the
                                   older DTCM group is cleared and the register-file group stays
``lockstep_core_reset_block_``     a WB flip of the checker hart in cycle 300 with a core reset at
``edge_before``                    cycle 300: the last checker cycle before its block is compared, so
                                   the register-file group and the error rise in cycle 302
``lockstep_core_reset_block_``     the same flip in cycle 301, the first cycle of the checker hart's
``edge_first``                     block: the error stays low (the register-file group is left out of
                                   our compare, which does not model the block)
=================================  ==================================================================

The resets without a fault are covered by the reset programs, which reach
the first cycle after each reset with an access: ``core_reset_early`` and
``core_reset_mid_program`` for the core reset, ``system_reset_mid_program``
and ``system_reset_first_fetch`` for ``rst_ni``. The interrupt, tail-chain,
``wfi`` and ECC programs (``irq_*``, ``ecc_*``, ``ecc_data``,
``dma_itcm_wfi``) show that the synchronized interrupt lines and the
corrected-error events reach both harts in step.

Four runs of ``lockstep_regfile_checker`` show that the lockstep checks can
fail. ``tb_catches_lockstep_group`` expects group 40 where the flip gives 80,
and the wrong group must be reported. ``tb_catches_lockstep_late_error`` and
``tb_catches_lockstep_early_error`` give our model a detection latency of 5
and 3 cycles, and the error one cycle early or late against it must be
reported. ``tb_catches_lockstep_blind_compare`` leaves every group out of our
compare, and the error that the block raises must then be reported as one
without a difference.

Fifteen programs also run on the build without the checker hart
(``LOCKSTEP_OFF_PROGRAMS`` in ``dv/tb/tb.mk``): ``alu``, ``branch``,
``muldiv``, ``loadstore``, ``btic_loops``, ``irq_nesting``, ``irq_wfi``,
``dma_strict``, ``debug_halt``, ``debug_step``, ``periph_lat3``,
``lockstep_self_test``, ``fpu_timing``, ``foc_stack`` and
``stack_traffic_1``. Each must pass the commit check against the
model, which predicts ``mcycle``, and report the same commit and cycle
counts as the default build.

Lockstep results
~~~~~~~~~~~~~~~~

``make -j3 test-top`` on the design with the checker hart (the merge of the
lockstep unit and the hart boundary), outside CI:

==============================  ==============================================
runs                            result
==============================  ==============================================
all of ``test-top``             257 passed, 0 failed, no known failure
the 213 programs and checks     passed with the error checked low in every
from before the checker hart    cycle; our compare found no difference in any
                                of them
28 lockstep programs            passed: every fault program saw its episode
                                with the expected groups and the error at
                                exactly ``t + 4``, and the flip into unused
                                ``s7`` raised nothing
12 runs without the checker     passed, with the same commit and cycle counts
hart                            as the default build
4 lockstep checks that must     passed (each failed as intended)
fail
==============================  ==============================================

The fault-site file was then taken from a path outside the worktree, with
the same content as the committed one but for one comment. After its merge
and the move of the checkers' switch-off to the first flip, the 28 lockstep
programs, the 4 checks and the 12 runs without the checker hart were run
again and passed.

``make -j3 coverage`` on the same design ran 308 runs, all passing, the
lockstep programs among them. It measured 2847 of 2847 lines (100%) and 1184
of 1185 branches (99.9%), with 55 lines and 22 branches in
``rtl/lockstep/``, and 744 of 746 cover points hit with the 2 exclusions,
none missed. Every point of ``ams_lockstep_cover`` was hit: each group
rising by a difference (the register-file group 17 times, fetch 10, DTCM 8,
the others once), the completed self-test walk 4 times, a clear with the
error set 6 times, and a clear at a new difference, a core reset and
``rst_ni`` with the error set once each.

Float programs (``dv/tests/cases/fpu/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The float programs are built with ``-march=rv32imc_zfinx`` and run like every
other program, each commit and its cycle against the model, and the ISA ones
also against QEMU with Zfinx in place of F (``make qemu-check``).

=============================  ===============================================
program                        what it drives
=============================  ===============================================
``fpu_arith``                  every instruction in the five static modes and
                               in dynamic mode with each legal ``frm``, on
                               operands that round differently in each mode
``fpu_special``                signed zeros, infinities, quiet and signaling
                               NaNs, subnormals, overflow and underflow by
                               mode, the saturation table, ``fmin``, ``fmax``,
                               compares and the ten classes
``fpu_sign_injection``         FP-2: payloads kept, no flag
``fpu_illegal``                100 illegal encodings, each trapping with its
                               bits in ``mtval``
``fpu_csr``                    ``fflags``, ``frm`` and ``fcsr`` fields,
                               accrual, ``mstatus.FS`` and ``SD``, U-mode
``fpu_timing``                 44 issue distances: use latencies, pairing with
                               each other kind, the FMA beside an instruction
                               using both its ports, the ``frm`` wait
``fpu_irq_divide``             an interrupt in every cycle around ``fdiv.s``
                               and ``fsqrt.s``
``fpu_irq_pipeline``           an interrupt in every cycle around four
                               pipelined ops
``fpu_slot_mode``              slots at every phase of a float op under DMA,
                               with ITCM writes
``fpu_debug``                  halts inside ``fdiv.s``, the float CSRs through
                               the register access port, 30 single steps
``fpu_lockstep_pipeline``      a flip in the checker hart's FPU stage
                               register, caught at the register-file write
                               port at t + 4
``fp_arith``, ``fp_illegal``   the model's own float programs: results,
                               encodings and flags
``fp_irq_divide``              an ``fdiv.s`` abandoned and issued again
``fp_timing``                  latencies, pairing and the ``frm`` wait
=============================  ===============================================

The random generator mixes float instructions with special operands and
random rounding modes into the ``random_float_*`` programs and the
``float_traffic_*`` programs with interrupt, DMA and peripheral traffic. The
float FOC step (``foc_float``) is the fixed-point step written again in single
precision and is checked bit for bit against a host build of the same C,
which both compile with ``-ffp-contract=off``.

FPU unit test and the SoftFloat check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-fpu`` drives ``ams_fpu`` alone (``dv/unit/fpu/tb_fpu.sv``) and
takes every expected result and flag from the model's float function over
DPI. Each of its five runs checks 565,556 pipelined ops and about 6,700
``fdiv.s`` and ``fsqrt.s`` with about 840 aborts, under random stalls, and
fails if an op and mode pair or an abort cycle got no case.

``make test-softfloat`` checks the model's float arithmetic itself against
Berkeley SoftFloat in its RISC-V configuration, through the ``softfloatpy``
binding, which the target installs into a virtual environment in the build
folder (Debian's Python refuses a package installed beside its own, and
``.ci/run`` installs ``python3-venv`` where it is missing): 374,069 directed cases (every special-value pair of each instruction,
every triple of the fused multiply-adds, halfway, underflow and cancellation
cases) and 1,830,000 random ones on fixed seeds, over every instruction and
rounding mode. SoftFloat has no sign injection, ``fmin``, ``fmax`` or
``fclass``, so the script checks those against its own rules from the
interface specification.

Stacking programs (``dv/tests/cases/stack/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These programs set ``mstack.EN`` and check the frame from both sides. Before
a take the thread puts a pattern into every register of the frame
(``FILL_FRAME_REGS``, where register ``n`` holds ``seed + 0x01010101 * n``)
and a value of its own into ``fcsr``. The handler reads its own frame at the
new x2. It checks the sixteen register words with ``CHECK_FRAME_WORDS``, the
``mepc`` word against the CSR and the zero word with ``CHECK_FRAME_MEPC``,
and the status word with ``CHECK_WORD`` against a value built by
``STATUS_WORD`` from its eight fields. Then it clobbers the frame's registers
and ``fcsr``, and after the ``mret`` the thread checks them all back with
``CHECK_FRAME_REGS``. Where a frame must stop early, the words it must not
reach are first filled with a marker (``FILL_WORDS``) and read back
unchanged. ``stack.h`` holds these macros, the frame offsets (``FR_RA`` and
so on) and the ``mstack`` bits, and ``stack_reset.h`` the common body of the
four reset programs.

Every commit is checked against the reference model as usual, and the frame
writes reach the memory compare through the model's frame queue (see *Commit
check*). ``ams_stack_checker`` and ``ams_stack_frame_checker`` are bound in
every run. QEMU has no register stacking, so these programs run against the
reference model alone, and none of them is in ``make qemu-check``.

==============================  ==================================================
program                         what it shows
==============================  ==================================================
``stack_entry``                 one stacked entry and return with every frame
                                field away from its reset value (level 1 with 3
                                saved, PFRAME set, MPIE set with MPP U, ``frm`` 3
                                with ``fflags`` 5): x2, the frame and the CSRs in
                                the handler, every register and ``fcsr`` after
                                the return
``stack_user_entry``            an entry from U-mode puts the frame below
                                ``mscratch``, which takes the user's x2, and the
                                ``mret`` exchanges them back and returns to U with
                                every register restored. An ``ecall`` from U then
                                finds ``mscratch`` in place
``stack_chain``                 a stacked ``mret`` chains without reading, so B
                                runs on A's frame and its own ``mret`` restores
                                the thread. With the enable set, an ``ecall``
                                handler's ``mret`` (FRAME clear) returns instead
                                of chaining, and with the enable clear a plain
                                ``mret`` chains as before and leaves FRAME and
                                PFRAME alone
``stack_chain_arrival``         a third source arrives one cycle later at each of
                                30 steps around a stacked ``mret`` that chains in
                                its first cycle. While it is early enough for the
                                chain cycle it takes the chain, later it follows,
                                and the thread checks that the switch comes once
                                and that every step runs both handlers
``stack_mret_sweep``            an interrupt arriving in every cycle of a stacked
                                ``mret``'s reads, from before the ``mret`` to
                                after its commit. The chained handler counts the
                                doublewords restored before the chain, and the
                                count must step through 0 to 8 one cycle at a
                                time and then give way to the return
``stack_context_switch``        a handler that swaps the tasks' x2 and
                                callee-saved registers through their control
                                blocks, so the ``mret`` reads the other task's
                                frame. The second task starts from a frame built
                                by hand, and each task checks its registers,
                                ``fcsr`` and x2 when it runs again
``stack_nested_c``              plain C handlers behind a call and ``mret``
                                wrapper, nested three deep by priority. Each
                                checks its frame and the CSRs, sets MIE and runs
                                a sum loop checked against closed forms, so a
                                register that a nested entry failed to save or
                                restore gives a wrong sum
``stack_float``                 a handler that sets ``frm`` to RUP and raises NV,
                                after which the thread's divides round down again
                                with its own ``fcsr`` (Zfinx through ``.insn``)
``stack_bad_base``              entries with x2 misaligned and with the frame
                                reaching below and above DTCM write nothing and
                                take a store access fault with the base in
                                ``mtval``. Stacked ``mret`` instructions with a
                                misaligned x2 or one outside DTCM read nothing and
                                take a load access fault with x2 in ``mtval``
``stack_frame_ecc``             hand-built frames with FRAME set by software.
                                Corrected errors in DW0 and DW3 cost nothing. A
                                double error in DW0, DW4 or DW9 ends the reads
                                with a load access fault at the doubleword's
                                address, with only the doublewords before it
                                restored. DW5 behind the bad DW4 is still read and
                                corrected, and DW6 is never read
``stack_frame_pmp``             a hand-built frame whose DW4 a locked PMP entry
                                refuses to machine-mode reads. The reads end there
                                with a load access fault at DW4's address, DW1 to
                                DW3 restored and nothing later
``stack_chain_ecc``             stacked ``mret`` instructions that chain in each
                                cycle of their reads over a doubleword with a
                                corrected error, which is reported only when the
                                chained handler's own ``mret`` reads it
``stack_handler_access``        loads from DTCM, ITCM and a peripheral and stores
                                to each, every one the first instruction of its
                                own stacked handler, which must wait for the
                                frame. The thread checks what the loads returned
                                and what the stores left
``stack_hs1_exceptions``        an ``ecall``, an ``ebreak`` and a breakpoint
                                exception inside a stacked handler, each moving
                                FRAME into PFRAME and back through its plain
                                ``mret``, then a preemption with the enable
                                cleared, after which the handler's own ``mret``
                                still unstacks the thread
``stack_hs2_return_fault``      returns from U-mode entries into code that a PMP
                                entry denies to U, directly and through a jump
                                that the BTIC learned in M-mode. The return
                                stream is checked with the frame's MPP, so the
                                fetch faults in U after the ``mret`` commits,
                                with x2 and ``mscratch`` already exchanged back
``stack_hs3_slots``             stacked entries in slot mode at every slot phase,
                                on four seeds, with a preemption as early as the
                                frame check allows and a third source around the
                                second handler's reads, so that its ``mret``
                                chains during the reads at several steps
``stack_owed_slots``            slot mode at all 16 slot phases on four seeds, a
                                stacked ``mret`` whose reads chain in ``m+10`` or
                                ``m+11``, which owes two slots at three phases
                                and has a slot fall due while an owed one is
                                taken at a fourth, and the chained handler's
                                check of every frame word
``stack_hs4_pmp_frame``         a locked PMP region refusing each of the ten frame
                                writes in turn, at both alignments. The handler's
                                first instruction is a peripheral store that must
                                never reach the bus, and the fault handler checks
                                the cause, the refused address, the state the
                                take left, x2 and which doublewords were written
``stack_hs5_vector_double``     a double error in the vector word during a stacked
                                entry from M-mode, from inside a stacked handler
                                and from U-mode. The first three doublewords are
                                written, x2, ``mscratch`` and FRAME are put back,
                                and a plain ``mret`` returns
``stack_debug``                 a halt requested two cycles after a stacked take
                                is held back until the frame check cycle has
                                passed. A single step over a stacked ``mret``
                                reads, commits and halts without chaining, and
                                the waiting source enters with a new frame after
                                the resume
``stack_dma_frame``             a partial slave write (``+dma_dtcm_write``) into
                                the upper half of DW9, offered in ``w + 1``,
                                lands after the frame's own write. The ``mret``
                                restores ``fcsr`` from the lower half, and the
                                memory compare expects the slave's data in the
                                upper half
``stack_core_reset_frame``,     a core reset in ``w + 5`` of a stacked take and
``stack_core_reset_reads``      about five cycles into a stacked ``mret``'s
                                reads, on two seeds. The rerun must find the hart
                                and the sequencer back at reset, and its own
                                frame below x2
``stack_system_reset_frame``,   the same with ``rst_ni``, after which the
``stack_system_reset_reads``    initializer runs and the program starts again
==============================  ==================================================

The model has stacking programs of its own, which run on the model alone
(``make model-stack``) and are described in the model's notes. Their slot
sweeps are the only programs that owe two slots at once. They are not part
of ``make test``, so CI does not run them.

Random programs
~~~~~~~~~~~~~~~

``dv/scripts/gen_random.py`` writes programs of random blocks from fixed
seeds (``RANDOM_SEEDS`` in ``dv/model/model.mk``), with loops that repeat so
that transfers find the BTIC on later passes. The fault seeds add misaligned
and out-of-map accesses and BTIC locks. ``test-top`` runs them in the
testbench, ``make model-random`` on the model and ``make qemu-check-random``
the fault-free ones on QEMU.

The programs ``random_traffic_N`` (``RANDOM_TRAFFIC_SEEDS`` in
``dv/sw/sw.mk``) run the same kind of code with everything around the hart
busy at once. The set holds seeds 1 to 24 and the seeds of wider runs that
failed at first or that raised the cover counts the most (38 and 40 of a run
over 25 to 48, and 125, 159, 185, 225, 241, 289, 325 and 327 of a run over
41 to 400). The generator's ``--traffic``
option draws the following from the seed and writes it on the program's
``tb-args`` line, so the testbench models run it and the model is told of it
like for any directed program:

==========================  ===========================================================
part                        what each seed draws
==========================  ===========================================================
interrupt sources           four to seven sources at random numbers, each level or
                            edge, with a priority from 1 to 15 (a quarter share one
                            with another source, for ties) and a handler that is plain,
                            nesting (saves ``mepc``, ``mstatus`` and ``mirqlevel`` and
                            sets MIE again) or raises an ``ecall``
line schedule               single pulses, groups that rise together, a second source
                            while the first handler runs, and level lines held for up
                            to 200 cycles, so that entries, nesting and tail chains
                            (also a source that arrives as the ``mret`` chains) come
                            at random points of the code
heartbeat                   one more enabled source at priority 0, which never
                            requests but ends a waiting ``wfi``. It pulses every 150
                            to 450 cycles and stays high from the end of the schedule
                            on, so no ``wfi`` can wait for ever
thread                      ``wfi``, threshold writes (0 to 15) and short stretches
                            with MIE or MEIE clear, mixed into the random code
arbiter mode                odd seeds switch slot mode on at the start and toggle
                            ``mtcmarb`` now and then, even seeds stay in strict mode;
                            the slot counter's phase in cycle 0 is drawn
DMA                         traffic in both TCMs with random delays and ready rates,
                            DECERR bursts, single and double errors in its regions,
                            overlapping reads, in some seeds ITCM writes while the
                            hart is held in reset (``+dma_hold``), and in two seeds
                            in five a schedule of slave writes into ITCM while the
                            hart runs (``+dma_itcm_write``), each copying a word of
                            code onto itself, so the program stays the same while
                            every write flushes the BTIC and makes the hart refetch.
                            The random bursts of those seeds keep to the read channel
peripheral bus              in seven seeds in ten, in both arbiter modes, loads and
                            stores at a latency of 1 to 8 cycles, with SLVERR, DECERR
                            and misaligned accesses in the fault seeds
debug                       three seeds in four halt the hart at a random cycle and
                            then again some cycles after each resume, read and write
                            registers and CSRs through the port, and step one to four
                            instructions
==========================  ===========================================================

With ``--mixed`` as well, a second draw from the seed adds writes of the
controller's enable, pending, priority and trigger registers from the thread,
a ``wfi`` inside stretches with interrupts masked, breakpoint comparators with
the exception action set by the thread and one with the debug action set by
the debug script, and partial, two-word and ITCM data writes by the slave
port. The programs ``mixed_traffic_N`` (``MIXED_TRAFFIC_SEEDS``) are the seeds
of a run over 1 to 120 that failed at first. The plain programs of every seed
are the same with or without ``--mixed``.

With ``--stack`` (which needs ``--traffic``) the generator turns register
stacking on over the traffic of the seed. The thread sets ``mstack.EN`` and
points ``mscratch`` at a machine stack of the program's own, where entries
from U-mode put their frames. Now and then it moves ``mscratch`` between two
tops of that stack, sets the enable again or reads ``mstack``. The handlers
keep no register of the thread and lean on the frame. They clobber any
register the frame holds, load from the whole frame and store into the slots
of t0 to t2 and a0 to a7, which the thread treats as data. A nesting handler
only sets MIE, since the status word brings ``mstatus`` and the levels back.
An ``ecall`` handler still saves ``mepc``, ``mstatus`` and ``mirqlevel``,
because its own trap overwrites them and the chain check of its ``mret``
reads them. With ``--float`` the handlers also do float work with rounding
modes and flags of their own, which the frame's ``fcsr`` undoes. The debug
script may read ``mstack`` and writes ``dscratch0`` where it would have
written ``mscratch``.

The set holds ``stack_traffic_N`` for seeds 1, 3, 4 and 10
(``STACK_TRAFFIC_SEEDS``), ``stack_mixed_traffic_3`` and
``stack_float_traffic_6``. Seed 1 brings slot mode and debug halts, seed 10
many U-mode stretches and ``ecall`` handlers, the mixed seed 3 the mixed
writes in slot mode and the float seed 6 float work in the handlers. Seeds 3
and 4 come from a run over seeds 1 to 12 of each kind, where the model and the
design first disagreed on them (a slot in the first WB cycle of a stacked
``mret``, and a slave write into ITCM that waits through a stacked take).
``make random-cover`` counts these programs with the others, and stacking has
no floors of its own.

Every program ends with a loop on ``mcycle`` until the drawn end cycle, which
lies after the last line change and after the latest the debug script can
end, so every part of the draw reaches the hart. The handlers keep their own
frame below the thread's stack,
and the debug module writes only registers that no handler or trap handler
holds an address or a saved value in.

Each of these runs has a time limit of 300 seconds (``RANDOM_TRAFFIC_TIME_LIMIT``
in ``dv/tb/tb.mk``), so a simulation that stops advancing fails instead of
holding up the suite. The commit trace of these runs is on (``+trace``), and
``make random-cover``
(part of ``make test``) counts from the logs what the whole set reached:
interrupt entries, tail chains, nested entries, entries from U-mode and from
a waiting ``wfi``, ``wfi`` that waited, threshold writes, debug halts and
steps, DMA bursts, programs in slot mode, with ITCM DMA in reset and with
ITCM writes while the hart runs, peripheral accesses and error responses. Each count has a floor in
``dv/scripts/random_cover.py``, and a count below it fails the target.

QEMU cross-check
~~~~~~~~~~~~~~~~

``make qemu-check`` runs the ISA, BTIC and PMP programs on the model and on
QEMU and compares them commit by commit, and ``make qemu-check-random`` does
the same for the random programs without faults. The programs left out are
listed in ``QEMU_SKIP`` in ``dv/model/model.mk``, each with its reason.
Among them is ``pmp_misaligned``, because QEMU takes the access fault ahead of
the misaligned trap where the hart takes the misaligned trap first, a choice
the privileged specification leaves open (*PMP check*).

A fetch that faults is a commit of the model, with its cause and ``mtval``,
while QEMU logs the trap between two instructions. ``qemu_check.py`` therefore
pairs a fetch fault of the model with the trap that QEMU logged after the
previous instruction, and compares its ``mepc`` and ``mtval``. Without this
pairing every instruction access fault looked like a disagreement, which is
why the PMP programs were once left out of the cross-check.

Running
-------

=========================================  ==================================================
command                                    what it does
=========================================  ==================================================
``make test-top``                          every timing, ISA, BTIC, reset, DMA, interrupt, PMP,
                                           lockstep, stacking and random program, the FOC
                                           steps, the programs on the build without the
                                           checker hart, the runs at the proof sizes and the
                                           checks that must fail; a line a program, then
                                           ``N passed, M failed``
``make test-lockstep0``                    the programs on the build without the checker hart
                                           alone
``make test-small-sizes``                  the runs at the proof sizes alone
``make run-top PROGRAM=name``              one program
``make ipc``                               FOC run and its IPC against the 1.25 target, the
                                           float step, and the stacked handler's entry,
                                           return and step cycles with stacking on and off
``make random-cover``                      the counts of the random programs with traffic
                                           against their floors
``make tb-verilator``                      the same testbench built by Verilator
``make coverage-build``                    the Verilator build with line and user coverage
=========================================  ==================================================

``test-top`` writes one result file a program under ``build/tb/run/``, next
to a log for every seed, so ``make -j`` runs programs side by side. A failure
listed in ``dv/tb/known_failures.txt`` is reported with its reason but does
not fail the target, and a listed program that passes is pointed out.

Continuous integration
----------------------

``.ci/run`` installs the RISC-V compiler, QEMU and Python's ``venv``
module when they are missing, checks that every tool is there and runs
``make -k -j$(nproc) ci``. The one Python package the checks import,
SoftFloat's binding, goes into a virtual environment in the build folder
(``make test-softfloat``), because Debian's Python refuses installs of its
own. The
``ci`` target builds every program first, in a make of its own, and then runs
six parts under one job server: lint, elab, the proofs, coverage, the tests
and the mutants. Make starts jobs in the order in which it meets them, so the
proofs come first, longest task first, then coverage with its Verilator
builds, then the tests. A mutant row starts as soon as its own test has
passed on the unmutated tree, and fills the slots that the tests leave.

The tests part holds the result ``foc_ipc``, so an IPC of the FOC step
below its 1.25 target fails ``make test`` and CI as it fails ``make ipc``,
while the slack target of 0 ps is checked by ``make synth``, which runs
outside CI.

A part that fails does not stop the others. Each part that passes leaves a
stamp in ``build/ci/``, and ``.ci/run`` prints every part as passed or FAILED
and fails when a part failed or never ran. It ends with the wall time and the
CPU time of all checks.

On the 8-core developer machine the run has 8 job slots. A prove task runs
its base case and its induction side by side and takes a second slot for that
from the same job server. The simulator compiles with more than one thread,
so the load can rise a little above 8 at times.

The run at 0fee91e, with both harts, their FPUs and register stacking,
passed every part in 48 min 32 s of wall time, 316 min of user CPU time and
20 min of system time on the 8-core developer machine, which ran proof tasks
of other work beside it.
That is past the half hour that CI should keep to (see the README's known
issues).

The split by part below was measured with release 1.3's RTL, each part run
alone with two or three jobs through a timing wrapper kept outside the
repository, on a machine that other jobs loaded to between 10 and 18, so the
CPU figures are somewhat high. Rows marked as estimated were scaled from a
sample.

==================================  ==============  ==============================
part                                CPU time        how it was measured
==================================  ==============  ==============================
lint                                39 s            whole part
elab                                2 s             whole part
unit tests in the simulator         291 s           whole part (14 targets)
model, QEMU and SoftFloat checks    111 s           whole part
coverage, 19 Verilator builds       about 30 min    whole part, before the two
                                                    changes below (25 min for
                                                    the unit builds, 7 min for
                                                    the top-level build)
coverage, unit runs                 279 s           whole part (84 runs)
coverage, top-level runs            45 to 55 min    estimated, about 1 ms a
                                                    simulated cycle
simulator, top-level runs           100 to 130 min  estimated from 76 of the
                                                    328 results by their cycles
formal                              about 35 min    process times in the logs of
                                                    a CI run
mutants                             about 25 min    estimated from 6 rows
==================================  ==============  ==============================

Two changes cut the coverage builds to about half. Verilator's own library
sources are compiled once (``dv/cov/runtime_cache.sh``) and copied into every
coverage build, and the C++ that Verilator writes for each testbench
compiles at ``-O1`` instead of ``-Os``, which runs no slower. The coverage data of the 84 unit runs and of a
sample of 20 top-level programs (35 runs) came out byte for byte the same.
The mutant rows share one build check of the unmutated design for each file
list. The simulator compiles the whole design in every top-level run, and
its batch mode, which would share one compile, refuses the random start
state that every run uses.

Results
-------

Measured by ``.ci/run`` in a clean clone at commit 11bc1af (release 1.4's
RTL), where lint, elaboration, the tests and the mutants passed. Its coverage
part failed on three runs and its formal part on one task (the README's
*Measured results* gives both and what followed). The model and QEMU targets
ran as part of ``make test``, and ``make ipc`` was run on the same RTL.

==========================  ======================================================
target                      result
==========================  ======================================================
``make test-top``           365 passed, 0 failed, no known failure, with
                            ``lockstep_error_o`` checked in every cycle of every
                            run. Among them are the boot address programs, the
                            core reset block programs, the short-queue programs
                            at the proof sizes, the stacking, float and lockstep
                            programs, the runs without the checker hart and the
                            programs with traffic. A soak over seeds 41 to
                            400 of ``--traffic`` and 1 to 120 of ``--mixed``,
                            run outside CI before the FPU, found four model
                            faults, which are fixed, and three disagreements
                            that the specification now settles. The seeds of the
                            disagreements are in the set
``make random-cover``       every floor met over the 51 programs with traffic:
                            2598 interrupt entries, 1212 tail chains (75 to a
                            line that rose just before), 123 nested entries, 105
                            entries from U-mode, 136 from a waiting ``wfi``, 211
                            ``wfi`` that waited, 451 threshold writes, 255 debug
                            halts and 231 steps, 10905 DMA bursts, 27 programs
                            in slot mode, 22 with ITCM DMA in reset and 27 with
                            ITCM writes while the hart runs, 2607 peripheral
                            accesses and 152 error responses, 1105 float
                            instructions, 121 ``fdiv.s`` and ``fsqrt.s``, 127
                            with a dynamic rounding mode and 14 interrupt
                            entries behind a float op
``make ipc``                2725 instructions in 2088 cycles over 16 steps, IPC
                            1.305, above the 1.25 target. The steps hold 2 BTIC
                            misses and 19 mispredicts or ``jalr``. The float
                            step: 2961 instructions in 3725 cycles, IPC 0.795,
                            with 1 BTIC miss and 51 mispredicts or ``jalr``. The
                            step in a stacked handler: 278.9 cycles a step in
                            the handler, 13 cycles from the request to the
                            handler's first ``mcycle`` read and 26 from its last
                            read to the thread's, against 44 and 34 with
                            stacking off and a handler that saves its registers
``make model-isa``,         every program passes on the model alone
``model-btic``,
``model-irq``,
``model-pmp``,
``model-periph``,
``model-fpu``,
``model-random``
``make model-stack``        not part of ``make test`` and not run by CI
``make qemu-check``,        every program agrees with QEMU up to its end or to
``qemu-check-random``       the first transfer that depends on a value QEMU
                            implements differently, the PMP programs other than
                            ``pmp_misaligned`` to their end
unit tests                  all 14 pass (decoder, fetch, issue, load-store unit,
                            CSR file, multiply and divide, TCM, slave, master,
                            interrupt controller, PMP, debug, lockstep unit,
                            FPU), and ``make test-softfloat`` finds no mismatch
``make mutants``            43 rows killed and 3 proved equivalent (M005, M039
                            and M046) over 46 rows, none waived
==========================  ======================================================

Every disagreement between the model and the design found this way was
settled by the specification. Where the specification was silent, the rule
was written into it first (for example a resume or a ``wfi`` wake that meets
the slot of a slave write into ITCM), and then the model or the design was
changed to follow it.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and counts the
cover points of *Test plan* with Verilator, since the team simulator counts
neither. It builds the top-level
testbench and every unit testbench with ``--coverage-line``, runs every
program of ``test-top`` with the plusargs and seeds of its source (the checks
that must fail are left out) and every run of the unit fragments with their
seeds and plusargs, merges the data with ``verilator_coverage --write`` and
prints a table per RTL folder and the totals. Checker, bind and package files
are not counted. The target fails when a run fails, when a folder under
``dv/unit/`` has no run in ``coverage.mk``, when an exclusion has no reason or
matches nothing, or when the total line or branch figure is below 90%.

Verilator counts a line for every statement in a procedural block and a
branch for every arm of an ``if``, ``else if`` or ``case`` (``default``
included) and each side of a ``?:``. Continuous assignments hold no line of
their own, so a file made of assignments and instances only has no points,
and the report names it. A point counts once per source line, whatever
instance or testbench reached it, so the synthesis branch of the RAM wrapper
is covered by ``tb_ram72``.

==============================  ================================================
file                            contents
==============================  ================================================
``dv/cov/coverage.mk``          builds, runs and report (included by ``tb.mk``)
``dv/cov/sim_coverage.sh``      stands in for the simulator in
                                ``dv/tb/run_program.sh``
``dv/cov/run_unit.sh``          one unit testbench run and its result line
``dv/cov/coverage_main.cpp``    main loop of every coverage build
``dv/cov/coverage_report.py``   figures, least covered files, missed lines
``dv/cov/exclusions.txt``       excluded lines and cover points, each with its
                                reason
``dv/cov/cover.f``              the cover files of the top-level testbench
``dv/cov/ams_*_cover.sv``       cover modules of one unit and their binds
==============================  ================================================

Cover points
~~~~~~~~~~~~

Every cover point of *Test plan* is a ``cover property``, an immediate
``cover`` or a covergroup bin in a cover module under ``dv/cov/``, one file
per unit (``ams_tcm_cover.sv``, ``ams_csr_cover.sv`` and so on). The cover
modules are testbench code, so they stay out of ``rtl/``. Each file ends with
the ``bind`` statements that place its modules inside the RTL modules, where
``.*`` connects their ports to the ports and internal nets of the same name.
``dv/tb/tb.f`` names every cover file through ``dv/cov/cover.f``, and each
unit testbench's file list names its own unit's file, so the simulator runs
of ``make test`` compile and run them as well (it reports no cover counts).

A cover statement is reported as ``MODULE.LABEL`` (for example
``ams_itcm_cover.fetch_data_same_word``) and a covergroup bin as
``COVERGROUP.COVERPOINT.BIN``. Counts are summed over every instance of a
cover module and over every run, so a unit point counts whether the unit
testbench or a top-level program reached it. Verilator merges the instances
of a cover statement in a generate loop into one point, so indexed points
(error positions, divider iterations, NAPOT sizes, access alignments) are
covergroup bins. The decoder and the PMP check have no clock, so their points
are immediate covers and covergroups sampled from ``always_comb``, and their
counts are evaluations rather than cycles (Verilator may evaluate a block
twice in a time step).

The report lists every point with its count in ``report.txt`` and prints the
totals with every missed or excluded point. The target fails when a point
declared in a cover file is missing from the data, when a point was not hit
and is not excluded, when an exclusion matches no point or names a point that
was hit, and when an exclusion line cannot be read. An exclusion of a point
is a line ``cover NAME REASON`` in ``dv/cov/exclusions.txt``, where ``NAME``
may hold ``*``.

The outputs go to ``build/cov/``: ``report.txt`` with the table and every
missed line and branch arm per file, ``annotated/`` with the sources and
their counts, ``merged.dat``, and a log and result line per run.

A run that takes ``--random-init`` in the simulator starts from
``+verilator+rand+reset+2`` with the seed in ``+verilator+seed+N``. The
top-level runs hold assertions off until time 10, just past the first rising
edge (``+coverage_assert_from``). From a random start Verilator sees no
falling edge on a reset input that happens to start at 0, and resets that
the design derives through flops (the hart's among them) assert only at that
edge, so bound checkers fail on random state there. The simulator runs of
``test-top`` do check that edge.

Coverage results
~~~~~~~~~~~~~~~~

Measured by ``make coverage`` alone on release 1.4's RTL, after the entry
and stacking checkers were made to stop at a core reset's block: 408 runs,
all passing, over the design with both harts, their FPUs and register
stacking.

==========  =====  ===================  ===================
folder      files  lines                branches
==========  =====  ===================  ===================
core        24     1677 / 1677, 100%    743 / 744, 99.9%
debug       2      132 / 132, 100%      62 / 62, 100%
fetch       6      769 / 769, 100%      253 / 253, 100%
fpu         10     414 / 414, 100%      197 / 197, 100%
irq         2      123 / 123, 100%      67 / 67, 100%
lib         3      23 / 23, 100%        6 / 6, 100%
lockstep    4      55 / 55, 100%        22 / 22, 100%
master      1      49 / 49, 100%        35 / 35, 100%
pmp         1      8 / 8, 100%          6 / 6, 100%
slave       4      263 / 263, 100%      117 / 117, 100%
tcm         10     171 / 171, 100%      53 / 53, 100%
top         3      28 / 28, 100%        32 / 32, 100%
total       70     3712 / 3712, 100%    1593 / 1594, 99.9%
==========  =====  ===================  ===================

``ams_fpu_align.sv``, ``ams_fpu_normalize.sv``, ``ams_lockstep.sv``,
``ams_secded_dec.sv``, ``ams_tcm_arb.sv`` and ``ams_core.sv`` have no points.

The one exclusion is the three ``case`` arms of ``use_latency`` in
``ams_issue.sv``, which end in ``return`` inside a function. Verilator never
counts such an arm (we checked this on a small module, where every arm of
such a function read 0 although every value of its selector came along),
though the function runs in every issue cycle.

The one arm still missed is in ``ams_wb_commit.sv`` (line 350), debug logic
that neither the FPU nor stacking changed. It takes the debug cause from
pipe 1, so it needs a debug stop (an ``ebreak`` or a breakpoint that enters
debug mode) by the instruction in pipe 1.

Cover point results
~~~~~~~~~~~~~~~~~~~

The same run counted 1210 points, 1208 hit, 2 excluded with their reasons
and none missed. The owed slots of ``ams_stack_slot_cover``,
``two_slots_owed`` and ``slot_due_while_owed_taken``, are reached by
``stack_owed_slots`` on every seed, and ``chain_keeps_frame`` of
``ams_stack_csr_cover`` counts a chain in the first WB cycle of a stacked
``mret``, which the sequencer never sees because such a chain starts no
read.

Counts are summed over both harts, so every event of a program counts twice.
The stacking points with the fewest hits were ``mret_read_denied``,
``pframe_restored_from_frame``, ``pframe_from_failed_frame``,
``stacked_mret_with_enable_clear`` and the chain in ``m + 11`` of
``chain_during_reads``, at 2 each, and ``mret_bad_base`` at 4. The stacked
takes reached every slot phase of their window at least 8 times, and the
stacked ``mret`` instructions at least 11 times.

The two excluded points and their reasons:

=======================================================  ====================================
excluded point                                           reason
=======================================================  ====================================
``ams_pmp_cover.partial_overlap_lowest_match``           regions have a 4-byte grain and every
                                                         access is aligned and at most 4 bytes
                                                         wide, so no access straddles a region
                                                         edge
``ams_issue_cover.b_behind_taken_transfer``              fetch drops the halfwords behind a
                                                         predicted-taken transfer, so slot B is
                                                         never offered behind one
=======================================================  ====================================

Two points were reached only after a change to a testbench: the carries of
``mhpmcounter4`` and ``mhpmcounter5`` into their high halves, once the CSR
unit test picked those counters as often as the others.
