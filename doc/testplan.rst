Test plan
=========

Amidships-MCU is verified at two levels. The hardest units (the TCM
subsystem, the fetch path and the multiply and divide leaves) have testbenches
of their own with independent reference models. Everything else is checked at
the top level, where a testbench runs programs from the TCMs and compares every
commit, including its cycle, with an instruction-level reference model in C.
The model and the tests are written from *Interface specification* and
*Timing*, never from the RTL. QEMU cross-checks the model's instruction
results on the ISA programs, standing in for Spike.

This page lists the features, the test or program that covers each, and the
cover points we expect to hit. The cover points are written as cover
statements and covergroups in ``dv/cov/`` (one file per unit), and ``make
coverage`` reports each with its count (*Verification*, Coverage). A feature marked *covered* has its tests in the
repository and in ``make test`` or ``make formal``, and one marked *planned*
has none yet. Results are not recorded here. The README gives the measured
figures and the make target that produced each, and *Verification* the
results of the top-level suite.

Make targets
------------

========================  ==============================================================
target                    what it runs
========================  ==============================================================
``lint``                  Verilator ``-Wall`` and slang on the full-size and the small
                          build
``test``                  every unit test and the top-level programs, with assertions
                          on
``test-top``              the top-level programs alone
``elab``                  the synthesis front end reads the whole design (latches,
                          loops, undriven and multiply driven nets)
``synth``                 synthesis of the full-size design with a timing estimate at
                          the slow corner
``pnr``                   layout of the whole chip at both corners, equivalence and
                          the gate-level runs
``ipc``                   the FOC step, reporting instructions per cycle against 1.25
``model-*``               the programs of one group on the reference model alone
``qemu-check``            the ISA, BTIC, PMP and float programs on the reference model
                          and on QEMU, commit by commit
``random-cover``          counts of what the random programs with traffic reached,
                          against floors
``formal``                the proofs at small sizes and the simulator forms of their
                          extra checkers
``formal-stack-prove``,   the stacked take's proof and its cover from reset, outside
``formal-stack-cover``    ``formal`` (the proof does not close yet)
``coverage``              line and branch coverage of the RTL under Verilator over the
                          top-level programs and the unit testbenches, against a 90%
                          floor
``mutants``               every row of the mutant table against its test, each row
                          once its test has passed on the unmutated tree (see
                          *Mutants*)
``ci``                    every target that CI runs, under one ``make -k -j``
========================  ==============================================================

``make test`` (the result ``foc_ipc`` of ``test-top``) and ``make ipc`` both
fail when the FOC step's IPC is below 1.25, and ``make synth`` fails when the
worst slack is below 0 ps.

Unit tests
----------

TCM subsystem (``test-tcm``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench (``dv/unit/tcm/tb_tcm.sv``) drives random requests from every
requester on both TCMs against its own model of the arbiter, the
initializer, the scrubber and the error capture, and checks the SECDED code
with its own encoder built from the column rule.

Cover points:

* each pair of requesters meeting on one word in one cycle, on each TCM;
* a request in the first cycle after the initializer ends;
* ``rst_ni`` asserted in mid-traffic, and a request while the initializer runs;
* a hart request while ``hart_block`` is high;
* every single-bit error position (72) corrected, and double errors detected;
* a scrub performed, and a scrub dropped because its word was written first;
* two error reports in one cycle, and the overflow bit set;
* a held read-modify-write copy updated by another requester's write;
* a slot cycle in slot mode with and without a slave request.

The points are in ``dv/cov/ams_tcm_cover.sv``. The pairs and the slot cycles
are counted on each TCM, the error positions and the scrubber over both. The
held read-modify-write copies live in the slave port and the load-store unit,
so that point is ``held_word_written_in_return_cycle`` and
``held_word_written_while_waiting`` of the slave port and
``store_held_word_snooped`` of the load-store unit.

Fetch path (``test-fetch``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``dv/unit/fetch/tb_fetch.sv`` a behavioral ITCM with random grant drops feeds the fetch unit with random
programs of 16- and 32-bit instructions. An order checker walks the memory
image from every redirect target with the static rule and checks that the
offered stream has nothing lost, duplicated or out of order.

Cover points:

* a redirect to every halfword offset (0, 2, 4, 6), with a 32-bit first
  instruction spanning two packets;
* a predicted-taken transfer in every slot of a packet, and one whose halves
  lie in two packets;
* a back end redirect and a lookahead redirect in the same cycle;
* the queue full with the back end stalled, and the target offered within
  the guaranteed cycle after it;
* a grant lost in the first read of a stream and in a sequential read;
* single and double errors in packets that execute and in packets fetched
  after a taken transfer and never used;
* a fetch that runs past the end of ITCM (``fault_upper``);
* ``freeze_i`` high in every stage;
* BTIC hits, misses, hits whose bytes hold a transfer, locked victims, a miss
  with no victim, all pending fills in use, fills discarded, flushes by the
  hart and by the slave port, and ``mbtictag`` reads and writes;
* every packet that a hit supplies refused by the execute check.

The points are in ``dv/cov/ams_fetch_cover.sv``, bound to the ports of
``ams_fetch`` and ``ams_btic`` and to a few nets between the stages (the IF2
and IF3 lanes, the IF3 error reports, the queue count). An error in a packet
that is never used is one reported for a lane that is read but no longer
belongs to the stream. The execute check of hit packets counts a refusal of
the whole packet or of either word.

The per-word execute check in IF2 and on hits, and the interrupt vector read,
are not driven by this testbench. The PMP and interrupt programs of the
top-level suite cover them.

Multiply and divide (``test-muldiv``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``dv/unit/muldiv/tb_muldiv.sv`` both units are compared with SystemVerilog arithmetic in the testbench.

Cover points: zero, -1, the most negative and most positive values and powers
of two as either operand, divide by zero, signed overflow, every operation,
``en_i`` low in every cycle of an operation, an abort in every cycle of a
divide followed by a new divide, and ``done_o`` exactly 17 cycles after
``start_i``. They are in ``dv/cov/ams_muldiv_cover.sv``, with one bin per
iteration for the frozen and the aborted cycles of a divide.

FPU (``test-fpu``)
~~~~~~~~~~~~~~~~~~

``dv/unit/fpu/tb_fpu.sv`` drives ``ams_fpu`` alone and compares every result
and its flags with the float function of the reference model
(``dv/model/ams_model_fpu.c``, itself checked against SoftFloat by ``make
test-softfloat``). Operands lean on special values. The pipelined ops run back
to back under random gaps in ``en_i``, and ``fdiv.s`` and ``fsqrt.s`` runs are
interleaved with them and aborted in each of their cycles.

Cover points: every op in every rounding mode, each operand kind (zero,
subnormal, normal, infinity, signaling and quiet NaN) of either sign on every
float operand, pairs of kinds in add, multiply and divide, overflow in each
mode with either sign, every flag each class of op can raise, subnormal
results and tininess after rounding at the smallest normal number, FMA
cancellation, far addends and 0 * inf + qNaN, signed zeros of exact sums, NaN
operands of sign injection, fmin and fmax, the conversion limits, ``en_i``
low in each stage, and an abort in every cycle of an iterative op followed by
a new start. They are in ``dv/cov/ams_fpu_cover.sv``. The testbench samples
the case points once a result has been compared, so they count checked cases
only.

Decoder (``test-decoder``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every compressed form, assembled from ``dv/tests/cases/decoder/rvc_pairs.S``
with many operand values, must decode exactly like its 32-bit equivalent. The
32-bit forms of ``dv/tests/cases/decoder/base32.S`` are checked field by field
against the testbench's own decode, and sweeps of reserved and illegal
encodings must give ``CLASS_ILLEGAL``.

Cover points: every compressed opcode and funct field, every reserved
compressed encoding, HINT encodings, every SYSTEM encoding, shifts with
``shamt[5]`` set. They are in ``dv/cov/ams_decoder_cover.sv``, which names
each compressed form from the ISA tables rather than from the expander.

Issue control (``test-issue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/issue/tb_issue.sv`` drives ``ams_issue`` with random instruction
pairs and checks every issue decision against its own model of the pairing,
scoreboard, store, freeze and release rules of *Timing*.

Cover points: every pairing restriction blocking slot B, every use latency
stalling by its exact count, the store rule, a freeze from an ITCM load and
from an ITCM store, a freeze cancelled by a WB redirect, a divide ending its
group and blocking issue, and each release kind with frozen cycles between
anchor and release. They are in ``dv/cov/ams_issue_cover.sv``.

Load-store unit and CSR file (``test-lsu``, ``test-csr``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/lsu/tb_lsu.sv`` runs the load-store unit against behavioral TCMs with
a slave-port writer and injected errors. ``dv/unit/lsu/tb_csr.sv`` runs random
CSR accesses, traps and ``mret`` against a model of the CSR rules.

Cover points of the load-store unit: every size at every alignment on both TCMs, each misaligned
case, an address in each hole of the map, corrected and uncorrectable errors
on a load and on a store's read, a store killed in MEM, ``en_i`` low between
a store's read and its write with a snooped write to the same word. They are
in ``dv/cov/ams_lsu_cover.sv``.

Cover points of the CSR file: every CSR read and written from M-mode and
U-mode, legal and illegal, a write of each read-only CSR, an unsupported MPP
value, PMP entries locked as OFF, TOR, NA4 and NAPOT with writes to them and
to the address below, every counter inhibited, written and wrapping into its
high half, ``mret`` to each privilege with MPRV set, ``mbticsel`` and
``mbtictag``, accesses passed to the interrupt controller, ``mip.MEIP``,
chains on ``mret``, vector faults and the interrupt enables. They are in
``dv/cov/ams_csr_cover.sv``, where a covergroup crosses every CSR (ranges such
as ``pmpaddr`` as one bin) with the privilege and the direction.

AXI4 slave port (``test-slave``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/slave/tb_axi_slave.sv`` drives random bursts on both channels at
once against behavioral TCMs with an arbiter stand-in, a hart that takes
cycles and writes words, slots and injected errors, and checks every TCM
write, read beat and error report against its own model. Its beat addresses
follow the port's rules for WRAP bursts outside AXI: a length other than 2,
4, 8 or 16 beats runs as INCR, and an unaligned start reaches the words of
the burst from the address aligned down. The run asks for both kinds.

Cover points: every burst type, size and length class, partial, full and
empty strobes, beats outside the TCMs, a partial beat whose held word is
written by the hart in its return cycle, an ITCM write waiting for a slot in
each arbiter mode, single and double errors on reads and partial writes, and
a reset in mid-burst. They are in ``dv/cov/ams_slave_cover.sv``, except the
ITCM write waiting for a slot, which is seen at the slot counter (it knows the
arbiter mode) and is in ``dv/cov/ams_tcm_cover.sv``.

Interrupt controller (``test-irq``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/irq/tb_irq.sv`` checks the controller against its own cycle model:
random level and edge sources, CSR programming, entries, ``mret`` and chains
from a pipeline stand-in, and resets in mid-traffic.

Cover points: the request exactly two cycles after the synchronized cycle 0,
priority ties, a request blocked by the threshold and by the current level,
priority 0, an edge pending bit cleared by entry and by a CSR write, a chain
candidate in the cycle of an ``mret``, and a wake for a source below the
threshold. They are in ``dv/cov/ams_irq_cover.sv``.

PMP check (``test-pmp``)
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/pmp/tb_pmp.sv`` compares the checker with a byte-level model of the
rules in *PMP check*.

Cover points: every address mode locked and unlocked, overlapping regions, an
access that only partly overlaps the lowest matching entry, TOR with a base at
or above its top, NAPOT of every size up to the whole space, and each
privilege with each access type. They are in ``dv/cov/ams_pmp_cover.sv``. An
access that only partly overlaps a region cannot occur in this design,
because regions have a 4-byte grain and every access is aligned and at most 4
bytes wide, so that point is excluded with this reason.

Debug (``test-debug``)
~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/debug/tb_debug.sv`` runs the whole core complex with a model of
the debug module and a small loop program. It halts the program at random
points and checks every latency of *Debug*, reads and writes registers and
CSRs, and steps through the loop against its own model of the program.

Cover points: ``ebreak`` into debug mode in both privilege modes, both
comparator actions, an abandoned divide, an interrupt that becomes pending
while the hart is halted, every error of the register port, and have-reset
with its acknowledge. Slot mode is not used, so frozen cycles during a halt or
an access are not covered. The points are in ``dv/cov/ams_debug_cover.sv``.
The abandoned divide is seen at the commit logic (a divide flushed by a debug
entry), and the interrupt raised while halted is a top-level point.

AXI4 master port (``test-master``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/master`` drives the port from a stand-in for WB with random
accesses of every size, direction and privilege, against a slave model with
random ready and response delays and OKAY, SLVERR and DECERR answers, and
with hart resets in mid-transfer. The slave model also answers before the
address phase has ended and sends stray B and R responses while nothing of
that direction is outstanding. ``bready`` and ``rready`` are compared in
every cycle with the phase of the transfer, so a store whose AW is accepted
first must keep ``bready`` low until the cycle after its W handshake, and a
stray response must be neither accepted nor passed to the hart.

Cover points: reads, writes, both error responses, a response held over a
frozen cycle, a response dropped after a hart reset, and a request blocked
while the hart's requests are blocked. They are in
``dv/cov/ams_master_cover.sv``.

Top-level tests
---------------

The top-level testbench (``dv/tb/ams_tb.sv``) loads a program by backdoor
after the initializer, releases the core reset and compares every commit lane
with the model. A program ends with its store to ``tohost``. A program whose
hart never gets there ends halted by its debug script (``+end_halted``),
after the script has read the trap CSRs, and it passes only when it has
compared at least ``+min_traps`` traps with the model. ``test-top`` runs every
program below on fixed seeds, starting from a random state.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - feature
     - covered by
     - status
   * - RV32IMC instructions and every RVC form
     - ISA programs in ``dv/tests/cases/isa/`` (``alu.S``, ``branch.S``,
       ``loadstore.S``, ``muldiv.S``, ``rvc.S``, ``c_kernels.c``), and random
       programs from ``dv/scripts/gen_random.py`` on fixed seeds
     - covered
   * - every exception cause with its ``mcause`` and ``mtval``
     - ``exceptions.S``, ``misaligned.S``, ``access_fault.S`` in
       ``dv/tests/cases/isa/``
     - covered
   * - CSR access rules, WARL fields, PMP register locks, counters,
       ``mcounteren`` from U-mode, the controller CSRs and the numbers between
       them
     - ``csr_rules.S`` and ``counters.S`` in ``dv/tests/cases/isa/``
     - covered
   * - U-mode entry through ``mret`` and exit through ``ecall``
     - ``umode.S`` in ``dv/tests/cases/isa/``
     - covered
   * - issue groups, every pairing restriction and use latency, the store
       rule, the divide
     - ``alu_pairs.S``, ``use_latency.S``, ``store_rule.S``, ``divide.S``
       in ``dv/tests/cases/timing/``
     - covered
   * - ITCM load and store freezes, paired with taken transfers, ``jalr`` and
       mispredicts
     - ``itcm_freeze.S``, ``itcm_access_then_transfer.S``,
       ``divide_then_itcm_loads.S``
     - covered
   * - branch costs: predicted-taken miss 2, mispredict and ``jalr`` 4, WB
       redirects, at every target offset
     - ``branches.S``, ``target_offsets.S``, ``traps.S``, ``fence_i.S``,
       ``csr_refetch.S``
     - covered
   * - the proof sizes, with and without the checker hart: every commit's
       values as the model gives them where a queue of two packets makes
       issue wait for instruction bytes, with the commit cycles left out
     - ``small_queue_straight.S``, ``small_queue_loop.S`` and
       ``small_queue_li.S``, each run in ``test-top`` at the proof sizes and
       at the default sizes with its cycles checked
     - covered
   * - double errors in executed and in never-executed ITCM packets, single
       errors everywhere
     - ``ecc_fetch_corrected.S``, ``ecc_fetched_and_executed.S``,
       ``ecc_fetched_not_executed.S`` with the ``+flip`` and ``+double``
       plusargs, ``ecc_data.S`` in ``dv/tests/cases/isa/``
     - covered
   * - core reset alone in mid-program, ``rst_ni`` in mid-program and during
       the initializer, a fetch in the first cycle after each, ``mhartid``
     - ``core_reset_early.S``, ``core_reset_mid_program.S``,
       ``core_reset_long.S``, ``system_reset_mid_program.S``,
       ``system_reset_first_fetch.S``, ``system_reset_during_init.S``,
       ``hart_start_offset.S``, ``hart_id.S`` in ``dv/tests/cases/reset/``,
       and resets under interrupt, DMA, bus and debug traffic listed under
       *Release traceability*
     - covered
   * - a boot address outside ITCM or at an odd address: an instruction
       access fault on the first instruction in cycle 6, then a fault at
       ``mtvec`` = 0 every seven cycles
     - ``boot_addr_outside.S`` (0x0000_0100), ``boot_addr_odd.S``
       (0x8000_0101, with ``c.li`` and ``wfi`` at 0x8000_0100),
       ``boot_addr_odd_outside.S`` (0x0000_0101) in ``dv/tests/cases/reset/``,
       with and without the checker hart, ``boot_addr_odd_halt.S`` (a halt
       held through the start, ``dpc`` with bit 0 clear and a step that runs
       the ``c.li``), the cover points
       ``boot_odd_in_itcm``, ``boot_odd_outside_itcm`` and
       ``boot_even_outside_itcm``, and ``tb_catches_trap_floor``,
       ``tb_catches_end_running`` and ``tb_catches_no_reads``
     - covered
   * - what a core reset blocks from its first blocked cycle: a slot held by
       an interrupt entry, the hart's ECC reports, the debug and status
       ports, and ``lockstep_error_o`` at many phases
     - ``core_reset_block_slot_*.S``, ``core_reset_block_ecc_*.S``,
       ``core_reset_block_work.S``, ``core_reset_block_irq.S``,
       ``core_reset_block_dma.S`` in ``dv/tests/cases/reset/``, and the port
       check of ``ams_tb_core_reset`` in every run
     - fails on the design today (see *Core reset block* in *Verification*)
   * - IPC of at least 1.25 on the FOC step
     - ``dv/tests/cases/foc/`` through ``make ipc`` and ``foc_ipc`` in
       ``make test-top``
     - covered
   * - ``mcycle`` equal to the model's prediction for every program
     - every top-level program (the testbench compares every commit cycle)
     - covered
   * - BTIC hits, replacement, locks, flushes, every target offset, entries
       read back through ``mbtictag``
     - ``btic_loops.S``, ``btic_replace.S``, ``btic_lock.S``,
       ``btic_flush.S``, ``btic_offsets.S``, ``btic_spans.S``,
       ``btic_tag_read.S`` in ``dv/tests/cases/btic/``
     - covered
   * - BTIC short fills: a branch in the target's first 16 bytes taken on
       one pass and not on the next, a ``jalr`` at every halfword of them,
       an exception there, a flush by the target itself, and an interrupt
       taken before and after the target issues (ITCM loads delaying it),
       each followed by hits on the same target
     - ``btic_short_fill.S``, ``btic_short_fill_flush.S``,
       ``btic_short_fill_irq.S`` in ``dv/tests/cases/btic/``, and the slave
       writes of ``dma_itcm_work.S``
     - covered
   * - slave port traffic in both arbiter modes, DMA boot, DMA across core
       and system resets
     - ``dma_boot.S``, ``dma_strict.S``, ``dma_strict_busy.S``,
       ``dma_slot_mode.S``, ``dma_merge.S``, ``dma_overlap.S``,
       ``dma_hart_in_reset.S``, ``dma_core_reset.S``,
       ``dma_core_reset_long.S``, ``dma_system_reset.S`` in
       ``dv/tests/cases/dma/``
     - covered
   * - slave writes into ITCM while the hart runs, in strict and slot mode:
       new code that the hart then runs, a locked entry's target, and slots
       during interrupt entries and tail chains (every distance to the take),
       beside ``fence.i``, beside pending fills, during divides, during
       peripheral waits, a burst of four words across commits, and
       partial-strobe beats (their read slot, and a word with a double error)
     - ``dma_itcm_patch.S``, ``dma_itcm_btic_lock.S``, ``dma_itcm_irq.S``,
       ``dma_itcm_irq_slot.S``, ``dma_itcm_work.S``, ``dma_itcm_work_slot.S``,
       ``dma_itcm_periph.S``, ``dma_itcm_partial.S`` in
       ``dv/tests/cases/dma/``, with the ``+dma_itcm_write`` schedule told to
       the model, and
       ``dv/unit/fetch/tb_fetch.sv`` for the flush
     - covered
   * - a ``jal`` and a backward branch that hit the BTIC, paired behind a
       peripheral load or store, with a slave write into ITCM whose slot falls
       in the access's wait after the hit, in strict and slot mode
     - ``dma_itcm_periph_hit.S`` in ``dv/tests/cases/dma/``
     - covered
   * - interrupt entry, priority, nesting, tail chains, ``wfi``, vector
       errors, abandoned divides, ``mip.MEIP``, levels saved by exceptions,
       slots held off during entries, DMA traffic during entries
     - ``irq_latency.S``, ``irq_priority.S``, ``irq_nesting.S``,
       ``irq_chain.S``, ``irq_wfi.S``, ``irq_wfi_slot.S``,
       ``irq_edge_level.S``, ``irq_enable_write.S``, ``irq_vector_double.S``,
       ``irq_divide.S``, ``irq_exception.S``, ``irq_ecall_level.S``,
       ``irq_mispredict.S``, ``irq_mip.S``, ``irq_slot_hold.S``,
       ``irq_dma_strict.S`` in ``dv/tests/cases/irq/``, and
       ``dma_itcm_wfi.S`` in ``dv/tests/cases/dma/`` for a ``wfi`` woken in
       the slot of a slave write into ITCM
     - covered
   * - PMP checks on fetch (IF2 and BTIC hits), loads and stores, locks and
       MPRV, misaligned accesses to refused words
     - ``pmp_data.S``, ``pmp_exec.S``, ``pmp_lock.S``, ``pmp_misaligned.S``,
       ``pmp_mprv.S``, ``pmp_entries.S`` in ``dv/tests/cases/pmp/``, all but
       ``pmp_misaligned.S`` also against QEMU
     - covered
   * - debug halt, resume, step, ``ebreak``, breakpoints, register access,
       have-reset, halts held back by an entry or an ``mret``, halts against
       stores, exceptions and a waiting ``wfi``, ``dcsr.prv``, interrupts
       during steps, slot mode, resumes held back by the refetch after a
       slave write into ITCM (full and partial beats, strict and slot mode)
       and not by a partial beat's read slot
     - ``debug_halt.S``, ``debug_step.S``, ``debug_step_irq.S``,
       ``debug_ebreak.S``, ``debug_trigger.S``, ``debug_havereset.S``,
       ``debug_holdback.S``, ``debug_stores.S``, ``debug_exception.S``,
       ``debug_wfi.S``, ``debug_privilege.S``, ``debug_slots.S``,
       ``debug_resume_itcm.S`` in ``dv/tests/cases/debug/`` with the
       testbench's debug module model, and ``dv/unit/debug/tb_debug.sv``
     - covered
   * - peripheral loads and stores: latencies, bus errors, misaligned
       accesses, AxPROT under U-mode and MPRV, wrong paths that never reach
       the bus, interrupts during a wait and against a faulting access, core
       resets during a load and a store
     - ``periph_lat1.S``, ``periph_lat3.S``, ``periph_lat9.S``,
       ``periph_errors.S``, ``periph_misaligned.S``, ``periph_umode.S``,
       ``periph_wrong_path.S``, ``periph_irq.S``, ``periph_irq_error.S``,
       ``periph_core_reset_load.S``, ``periph_core_reset_store.S`` in
       ``dv/tests/cases/periph/`` with the testbench's bus model, and random
       programs with peripheral accesses
     - covered
   * - peripheral loads and stores in slot mode: slots before an access
       reaches WB, in its first WB cycle, in the wait and in the cycle after
       the response, with SLVERR faults, a load paired behind an ALU
       instruction and interrupts falling due during the waits
     - ``periph_slot_mode.S`` in ``dv/tests/cases/periph/`` and
       ``dma_itcm_periph.S`` in ``dv/tests/cases/dma/``
     - covered
   * - Zfinx instructions on the integer registers: every instruction in
       every static rounding mode and in dynamic mode with each legal
       ``frm``, special operands and results, sign injection on NaNs, every
       illegal float encoding, and ``fflags``, ``frm`` and ``fcsr`` in M-mode
       and U-mode
     - ``fpu_arith.S``, ``fpu_special.S``, ``fpu_sign_injection.S``,
       ``fpu_illegal.S``, ``fpu_csr.S``, ``fp_arith.S``, ``fp_illegal.S`` in
       ``dv/tests/cases/fpu/``, the ``float_traffic_N`` programs, and ``make
       qemu-check``
     - covered
   * - float timing: use latencies, pairing, the dynamic-rm wait, ``fdiv.s``
       and ``fsqrt.s`` of 18 cycles, interrupts around pipelined and iterative
       float ops, slot cycles and slave writes into ITCM during float work,
       debug halts and steps over float ops, and a lockstep fault in the
       FPU pipeline
     - ``fpu_timing.S``, ``fp_timing.S``, ``fpu_irq_pipeline.S``,
       ``fpu_irq_divide.S``, ``fp_irq_divide.S``, ``fpu_slot_mode.S``,
       ``fpu_debug.S``, ``fpu_lockstep_pipeline.S`` in ``dv/tests/cases/fpu/``
     - covered
   * - random code with interrupts (levels, edges, priorities, threshold
       writes, nesting, tail chains, ``wfi``), DMA traffic in both TCMs in
       both arbiter modes, slave writes into ITCM while the hart runs,
       peripheral latencies and errors, and debug halts, steps and resumes,
       all at once
     - the ``random_traffic_N`` and ``mixed_traffic_N`` programs from
       ``dv/scripts/gen_random.py --traffic`` (and ``--mixed``), with
       ``make random-cover`` counting what the set reached
     - covered
   * - register stacking: frames written from M-mode and U-mode and read
       back, the frame bits across traps that do not stack, chains on a
       frame and during the reads, bad bases, PMP refusals, vector and ECC
       errors in a frame, slots owed during the windows, debug halts and
       steps, slave writes into a frame, resets in the middle of a frame
     - the programs in ``dv/tests/cases/stack/`` (*Verification*, Stacking
       programs), ``lockstep_stack_frame.S``, ``foc_stack.c``, and the
       ``stack_traffic_N``, ``stack_mixed_traffic_N`` and
       ``stack_float_traffic_N`` programs from ``gen_random.py --stack``
     - covered

Top-level cover points:

* both lanes committing in one cycle, and an exception in lane 1 while lane 0
  commits;
* each redirect kind (lookahead miss, EX redirect, WB redirect) with 0, 1 and
  2 frozen cycles between anchor and release;
* every CSR read in M-mode and in U-mode, legal and illegal;
* a store in MEM when an older instruction traps;
* a corrected error counted in ``mhpmcounter5`` and captured, then cleared;
* slot mode switched on and off while a program runs;
* ``mcycle`` and ``minstret`` written, inhibited and read back;
* every float instruction committed, each static rounding mode, and each
  ``frm`` value used by a dynamic-rm op;
* each of NV, DZ, OF, UF and NX accrued in ``fflags`` by a committed float op;
* an interrupt taken with a float op in EX, in MEM and in WB, and during an
  ``fdiv.s`` and an ``fsqrt.s``;
* a slot cycle with a float op in EX, in MEM and in WB, and during an
  iterative op;
* a dynamic-rm op right behind a write of ``frm`` committing four cycles
  after it, and a static-rm op behind the write and a dynamic-rm op behind a
  read committing one cycle after;
* ``fflags`` and ``fcsr`` read right behind a float op, and a float op right
  behind a write of ``fflags``;
* the ``rs3`` of an FMA written one, two and three cycles before it commits
  (taken from MEM, WB and the last write) and from the register file;
* a float op issued beside an ALU op, a branch, a load, a store and a
  multiply in either order, and beside a ``jal``, a ``jalr`` and a divide as
  slot B, and an ``fdiv.s`` or ``fsqrt.s`` as slot B behind an ALU op and a
  multiply;
* the first commit after a hart start from an odd boot address inside ITCM,
  from an odd one outside it and from an even one outside it.

The two lane points and the three boot points are in
``dv/cov/ams_top_cover.sv``. The boot points take ``boot_addr_i`` and the
commit trace only, so they count the start whatever the first commit is, and
the commit check decides whether it is the fault. The redirect releases
are counted in ``dv/cov/ams_issue_cover.sv``, the store in MEM beside an
older trap is ``store_killed_in_mem`` of the load-store unit, and the CSR
accesses, the corrected error, slot mode and the counters are in
``dv/cov/ams_csr_cover.sv``.

The float points are ``ams_float_cover`` in ``dv/cov/ams_top_cover.sv``,
bound into the back end. They are taken from the commit trace, ``fflags`` and
``frm``, and the back end's ports (the instructions offered and issued, the
FPU's issue and busy lines, the interrupt take and the freeze), so they do not
lean on the pipeline's inner state. An op flushed at the take counts as in EX
when it issued in the last moving cycle and in MEM when it was in EX then. A
slot cycle before the cycle in which a float op commits puts the slot in its
WB, and the commit distances of ``rs3`` and of the CSR points count moving
cycles only.

The core reset points, also in ``dv/cov/ams_top_cover.sv``, count the block
cycle before the hart reset asserts (the block high, the hart reset not yet)
with a slot held by an interrupt entry, with an ECC report from the hart,
with the hart halted, and with a debug register access that has not finished.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - case
     - test
     - status
   * - a branch target whose first 32-bit instruction spans two packets
     - ``dv/unit/fetch/tb_fetch.sv`` (redirect at offset 6) and
       ``dv/tests/cases/timing/target_offsets.S``
     - covered
   * - a locked BTIC entry after a DMA write to its target
     - ``dv/tests/cases/dma/dma_itcm_btic_lock.S`` and
       ``dv/unit/fetch/tb_fetch.sv`` (slave flushes with locked entries)
     - covered
   * - an interrupt in the same cycle as a mispredict redirect
     - ``dv/tests/cases/irq/irq_mispredict.S``
     - covered
   * - a double-bit ITCM error in a packet fetched but never executed
     - ``dv/unit/fetch/tb_fetch.sv`` and
       ``dv/tests/cases/timing/ecc_fetched_not_executed.S``
     - covered
   * - a new interrupt arriving as ``mret`` tail-chains
     - ``dv/tests/cases/irq/irq_chain.S``, and at random points in the
       random programs with traffic
     - covered

Delayed lockstep
----------------

Every top-level program runs with the checker hart, from random state that
differs between the harts, and ``ams_tb_lockstep`` compares the two harts
itself in every cycle and predicts the lockstep outputs from that compare
(*Verification*, Delayed lockstep). So the error is checked low in every
program, and in the fault programs it must rise exactly four cycles after
the first difference with the groups our compare found.

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - feature
     - covered by
     - status
   * - no difference and no error in a fault-free run, interrupts and
       corrected errors included
     - every program of ``test-top``
     - covered
   * - error and groups at ``t + 4`` after a flip in either hart's register
       file, the fetch address, a pipeline register of each stage,
       ``mstatus``, ``mepc``, a pending BTIC fill, a locked BTIC entry, the
       interrupt level, the stacking sequencer's doubleword index, an input
       and an output delay flop
     - the fault programs in ``dv/tests/cases/lockstep/``
     - covered
   * - a flip that never reaches a compared output raises nothing
     - ``lockstep_regfile_overwritten``
     - covered
   * - every group set by a difference
     - ``lockstep_fetch_address`` (0), ``lockstep_itcm_store`` (1),
       ``lockstep_dtcm_store`` (2), ``lockstep_input_delay`` (3),
       ``lockstep_periph_store`` (4), ``lockstep_debug_read`` (5),
       ``lockstep_irq_level`` (6), ``lockstep_regfile_checker`` (7)
     - covered
   * - clear, and a clear at the edge of a new difference
     - ``lockstep_self_test``, ``lockstep_clear_meets``
     - covered
   * - self-test: the full walk, a clear during it, a test too short, a
       difference during it
     - ``lockstep_self_test``, ``lockstep_test_clear``,
       ``lockstep_test_short``, ``lockstep_test_difference``
     - covered
   * - build without the checker hart: same commit cycles as the model and
       the default build, error and groups low, test failure one cycle
       behind the request
     - fifteen programs run with ``-GLOCKSTEP=0`` in ``test-top``, among
       them ``foc_stack`` and ``stack_traffic_1``
     - covered
   * - core reset and ``rst_ni`` without an error, each with an access in
       the first cycle after it
     - ``core_reset_early``, ``core_reset_mid_program``,
       ``system_reset_mid_program``, ``system_reset_first_fetch``
     - covered
   * - a core reset leaves the error, ``rst_ni`` clears it
     - ``lockstep_core_reset_clear``, ``lockstep_system_reset``
     - covered
   * - the checker side's block starts exactly with the checker hart's
       block window around a core reset
     - ``lockstep_core_reset_block_edge_before``,
       ``lockstep_core_reset_block_edge_first``, the unit test's block
       plants, ``ams_lockstep_checker`` in every run
     - covered at the window's start; its end only in the unit test
   * - the checks can fail
     - ``tb_catches_lockstep_group``, ``tb_catches_lockstep_late_error``,
       ``tb_catches_lockstep_early_error``,
       ``tb_catches_lockstep_blind_compare``
     - covered

Cover points, in ``dv/cov/ams_lockstep_cover.sv``:

* each group rising with no test compare in the two cycles before it;
* a self-test held for the whole walk and passed;
* a clear with the error set, and a clear at the edge of a new difference;
* a core reset and ``rst_ni`` with the error set.

In ``dv/cov/ams_lockstep_block_cover.sv``, bound into the output line: the
checker side's block window opening and closing, and the checker hart's reset
clearing a compare register that held a live value.

The design review's lockstep cases trace to these programs:

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - case
     - what must hold
     - covered by
   * - LS-1
     - a core reset brings the harts back in step with the error kept, a
       clear empties it, and a later fault is caught again
     - ``lockstep_core_reset_clear``
   * - LS-2
     - test compares set every group and the error, an incomplete walk
       fails, and a block without the checker hart fails the test
     - ``lockstep_self_test`` on both builds, ``lockstep_test_short``,
       ``lockstep_test_clear``
   * - LS-3
     - interrupts and corrected-error events reach the checker hart only
       through the delay line, so they raise no error
     - the interrupt programs (``irq_*``, among them ``irq_chain``,
       ``irq_wfi`` and ``irq_wfi_slot``, and ``dma_itcm_wfi``) and the ECC
       programs (``ecc_*``, ``ecc_data``) with the error checked low
   * - LS-4
     - a wrong result is caught at the register-file write port
     - ``lockstep_regfile_checker`` and ``lockstep_regfile_main`` (group 7
       at ``t + 4``)
   * - LS-5
     - payloads are compared only under the main hart's valid bits, and
       unreset state starts random
     - random state in every top-level run, with different values in the
       two harts; the gate-level run from X is not part of these tests

Release traceability
--------------------

For the release every feature was traced to the programs that reach it at
the top level, and each program was read to see that it does reach the case
and that the case is checked there, by the commit check against the model,
by QEMU or by the program's own results. Where no program did, a new one was
written. Programs are those of ``dv/tests/cases/`` under their group, and
``random_traffic_*`` are the random programs with traffic.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - feature
     - covered by
   * - base and compressed instructions, CSR access, ``fence.i``
     - ``alu.S``, ``branch.S``, ``loadstore.S``, ``muldiv.S``, ``rvc.S``,
       ``c_kernels.c``, ``csr_rules.S``, ``self_modify.S``, ``fence_i.S``,
       the random programs, and ``make qemu-check``
   * - machine and user privilege
     - ``umode.S``, ``periph_umode.S``, ``pmp_data.S``, ``pmp_mprv.S``,
       ``debug_privilege.S``
   * - two instructions a cycle, pairing limits, use latencies of ALU, load
       and multiply
     - ``alu_pairs.S``, ``use_latency.S``, ``store_rule.S``
   * - static prediction by the lookahead decoder, redirect costs, targets
       at every halfword and across two packets
     - ``branches.S``, ``target_offsets.S``, ``traps.S``, ``csr_refetch.S``
   * - BTIC hits, misses, replacement order, locks, flushes by ``fence.i``
       and by slave writes
     - ``btic_loops.S``, ``btic_replace.S``, ``btic_lock.S``,
       ``btic_flush.S``, ``btic_tag_read.S``, ``btic_short_fill*.S``,
       ``dma_itcm_patch.S``, ``dma_itcm_btic_lock.S``,
       ``dma_itcm_periph_btic.S`` (misses) and ``dma_itcm_periph_hit.S``
       (hits) paired behind peripheral accesses whose wait a slave write
       flushes
   * - full range of both TCMs, byte enables, misaligned accesses
     - ``dtcm_first_store.S``, ``loadstore.S``, ``misaligned.S``,
       ``access_fault.S``
   * - SECDED on fetch and data: corrected words cost nothing, double
       errors trap only when they reach commit
     - ``ecc_fetch_corrected.S``, ``ecc_fetched_and_executed.S``,
       ``ecc_fetched_not_executed.S``, ``ecc_data.S``, ``irq_vector_double.S``,
       ``dma_strict.S`` and ``dma_overlap.S`` (errors seen by the slave port)
   * - ``ecc_uncorrectable_o`` one cycle after a trap on an uncorrectable
       word, four cycles after a take with a bad vector entry, and never for
       a slave SLVERR or a bad packet that is not executed
     - ``dv/tb/ams_tb_error_port.sv`` in every program, against the model's
       traps
   * - scrub writes, the error captures and their syndrome, the counters of
       corrected errors and of slave slots
     - ``ecc_dtcm_scrub.S``, ``ecc_dtcm_scrub_slot.S``, ``ecc_itcm_data.S``,
       ``ecc_slave_read.S``, ``ecc_slots.S``, ``ecc_slots_slot.S`` against the
       model, with the memory compare on every corrected word. Reads after a
       fetch of a bad word stay unknown (see the model's notes), and
       ``test-tcm`` and ``test-csr`` check those parts against their own models
   * - divide of 18 cycles for any operands, abandoned by an interrupt
     - ``divide.S``, ``divide_then_itcm_loads.S``, ``irq_divide.S``
   * - peripheral bus: one access at a time, never on a wrong path, precise
       errors, latencies
     - ``periph_lat1.S``, ``periph_lat3.S``, ``periph_lat9.S``,
       ``periph_errors.S``, ``periph_wrong_path.S``, ``periph_misaligned.S``
   * - slave port in strict and slot mode, the slot in the timing,
       partial writes merged, boot by DMA
     - ``dma_strict.S``, ``dma_strict_busy.S``, ``dma_slot_mode.S``,
       ``dma_merge.S``, ``dma_itcm_partial.S``, ``dma_boot.S``,
       ``slot_mode.S``, ``itcm_freeze_slot.S``
   * - precise traps, counters, PMP modes and locks on fetch and data with
       no extra cycle
     - ``exceptions.S``, ``store_next_to_trap.S``, ``counters.S``,
       ``pmp_exec.S``, ``pmp_data.S``, ``pmp_lock.S``, ``pmp_misaligned.S``,
       ``pmp_entries.S`` (each of the 16 entries deciding a word, with
       QEMU)
   * - interrupt controller: 64 sources, level and edge, priorities and
       threshold, vectors, nesting, tail chains, ``wfi``
     - ``irq_edge_level.S``, ``irq_priority.S``, ``irq_latency.S``,
       ``irq_nesting.S``, ``irq_chain.S``, ``irq_wfi.S``, ``irq_mip.S``,
       and ``random_traffic_*``, whose draws reach sources 1 to 63
   * - debug: halt, resume, step, ``ebreak``, ``dcsr`` and ``dpc``, four
       address comparators
     - ``debug_halt.S``, ``debug_step.S``, ``debug_ebreak.S``,
       ``debug_trigger.S``, ``debug_exception.S``, ``debug_stores.S``
   * - entry in 10 cycles, also over a divide, and 10 plus the response
       time over a peripheral access
     - ``irq_latency.S``, ``irq_divide.S``, ``irq_dma_strict.S``,
       ``periph_irq.S``, and ``ams_irq_entry_checker`` in every run
   * - cycle counts equal to the model in every directed program
     - the commit check of every top-level run
   * - 1.25 instructions per cycle on the FOC step
     - ``make ipc`` and ``foc_ipc`` in ``make test-top``
   * - timing closure at 400 MHz
     - ``make synth`` and ``make pnr``, which are not simulations
   * - the four proofs (order through the aligner and BTIC, BTIC freshness,
       entry in 10 cycles, one TCM owner a cycle)
     - ``make formal``, and their checkers (``ams_fetch_checker``,
       ``ams_btic_checker``, ``ams_irq_entry_checker``, the TCM checkers)
       bound in every top-level run
   * - target whose first 32-bit instruction spans two packets
     - ``target_offsets.S``
   * - locked BTIC entry whose target a DMA write changes
     - ``dma_itcm_btic_lock.S``
   * - interrupt in the cycle of a mispredict redirect
     - ``irq_mispredict.S``
   * - double error in a packet that is fetched and never executed
     - ``ecc_fetched_not_executed.S``
   * - new source arriving as an ``mret`` chains
     - ``irq_chain.S`` and ``random_traffic_*``
   * - core reset alone in the middle of traffic
     - ``core_reset_mid_program.S``, ``core_reset_long.S``,
       ``dma_core_reset.S``, ``dma_core_reset_long.S``,
       ``dma_slot_core_reset.S`` (slot mode on, so the rerun must start in
       strict mode), ``periph_core_reset_load.S``,
       ``periph_core_reset_store.S``, ``irq_core_reset.S`` (nested handlers,
       a level line high and an edge pending), ``irq_core_reset_entry.S``
       (inside an entry), ``debug_core_reset.S`` (hart halted, step set, a
       comparator armed), ``debug_havereset.S``, ``hart_id.S``, and at the
       lockstep compare ``lockstep_core_reset_block_edge_before.S`` and
       ``lockstep_core_reset_block_edge_first.S`` (a checker hart difference
       in the last compared cycle and in the first blocked one)
   * - a halt request, a register read and interrupt lines held through a
       core reset, and a read caught by it
     - ``debug_halt_from_reset.S`` (halted in cycle 0, ``dpc`` at the boot
       address, cause 3), ``debug_access_core_reset.S`` (two core resets, a
       read done in the cycle before the first blocked cycle answered with
       the register, and one whose done would fall in that cycle dropped and,
       held through the reset, answered in cycle 1 with an error),
       ``debug_access_dropped.S`` (no done for a read whose done would fall
       in the reset), ``core_reset_irq_held.S``
   * - ``rst_ni`` alone in the middle of traffic, with no master valid
       raised while it is asserted
     - ``system_reset_mid_program.S``, ``system_reset_during_init.S``,
       ``dma_system_reset.S``, ``periph_system_reset_load.S`` and
       ``periph_system_reset_store.S`` (an access waiting for its response),
       ``irq_system_reset.S``, ``debug_system_reset.S``, with the bus model's
       check of the valids in every run and ``tb_catches_valid_in_reset``
   * - an access right behind each reset
     - fetch in cycle 0 (``system_reset_first_fetch.S``,
       ``core_reset_early.S``, ``hart_start_offset.S``), slave bursts taken
       at the first ready edge (``dma_core_reset.S``, ``dma_system_reset.S``
       with ``+dma_early``), a debug read held through a core reset
       (``debug_havereset.S``), and the first peripheral access of each rerun
       (``periph_core_reset_*.S``, ``periph_system_reset_*.S``)
   * - a boot address outside ITCM or at an odd address, which faults on the
       first instruction and then at ``mtvec`` = 0
     - ``boot_addr_outside.S``, ``boot_addr_odd.S``,
       ``boot_addr_odd_outside.S``, each with six traps against the model and
       ``mcause``, ``mtval``, ``mepc`` and ``dpc`` read through the debug port
       after the first fault and after five more, and ``boot_addr_odd_halt.S``
   * - Zfinx float instructions on the integer registers, every rounding
       mode, static and dynamic
     - ``fpu_arith.S``, ``fp_arith.S``, ``float_traffic_*``, ``make
       qemu-check`` (the float programs without interrupts, slots, debug or
       faults, and ``foc_float``), and ``test-fpu`` for every op in every mode
   * - IEEE 754 binary32 in full: subnormals, tininess after rounding,
       overflow by mode, canonical NaNs, signed zeros, fmin and fmax on NaNs
       and zeros, the conversion saturation table, the ten classes
     - ``fpu_special.S``, ``test-fpu`` against the model, and ``make
       test-softfloat`` for the model itself
   * - sign injection keeps a NaN's payload and quiet bit and raises no flag
     - ``fpu_sign_injection.S``
   * - illegal float encodings (LOAD-FP and STORE-FP, the ``fmv`` forms,
       compressed float loads and stores, formats other than single, rm 101
       and 110, dynamic rm with ``frm`` 5 to 7, unused funct fields), with
       the bits in ``mtval`` and no flag
     - ``fpu_illegal.S``, ``fp_illegal.S``
   * - ``fflags``, ``frm`` and ``fcsr``: reset, widths, set and clear forms,
       flags ORed onto a written value, read right after a float op, U-mode
       access, ``mstatus.FS`` and ``SD`` read as zero, access through the
       debug port
     - ``fpu_csr.S``, ``fp_arith.S``, ``fpu_debug.S``
   * - float use latencies of 2 and 18, pairing with every other class, at
       most one float op a group, ``fdiv.s`` and ``fsqrt.s`` ending their
       group, the dynamic-rm wait behind a write of ``frm`` or ``fcsr``
     - ``fpu_timing.S``, ``fp_timing.S``, ``float_traffic_*``
   * - an interrupt takes a float op like a multiply (committed in WB,
       flushed in EX and MEM) and abandons a running ``fdiv.s`` or
       ``fsqrt.s``, with the entry kept at 10 cycles
     - ``fpu_irq_pipeline.S``, ``fpu_irq_divide.S``, ``fp_irq_divide.S``,
       and ``ams_irq_entry_checker`` in every run
   * - slot cycles freeze a float op in place, and a slave write into ITCM
       drops the float ops in flight and abandons an iterative one
     - ``fpu_slot_mode.S``
   * - debug halts inside an ``fdiv.s``, steps over float ops, float CSRs
       through the register access port
     - ``fpu_debug.S``
   * - the checker hart's FPU compared at the register-file write ports
     - ``fpu_lockstep_pipeline.S`` (group 7) and every float program with
       the checker hart
   * - the float FOC step, bit for bit against the host build
     - ``foc_float`` and ``foc_float_dma_boot``, and ``make ipc``
   * - register stacking off: with ``mstack.EN`` clear, as after reset, the
       hart behaves as it did before stacking
     - every program that leaves the enable clear, with its cycles against
       the model, the hart's entry proof, which holds the enable and FRAME
       clear, and the plain chain of ``stack_chain.S``
   * - stacked entry: the frame of ten doublewords below x2 (below
       ``mscratch`` from U-mode, with the exchange), its status word, the
       handler in EX 10 cycles after the request, its first commit in
       ``w + 11``, no load or store of the handler in ``w + 7`` or ``w + 8``
     - ``stack_entry.S``, ``stack_user_entry.S``, ``stack_nested_c.c``
       (HS-8), ``stack_handler_access.S`` (HS-7), ``stack_float.S``,
       ``ams_stack_frame_checker`` (the simulator form of the stacked take's
       proof, which does not close yet) and ``ams_stack_checker`` in every
       run, and
       the cover points ``frame_position.written``,
       ``entry_from_machine_mode`` and ``entry_from_user_mode``
   * - stacked ``mret``: the reads in ``m`` to ``m + 9``, the registers and
       CSRs restored at the commit in ``m + 11``, the exchange back to U, the
       return fetch checked with the frame's MPP
     - ``stack_entry.S``, ``stack_user_entry.S``,
       ``stack_context_switch.S``, ``stack_hs2_return_fault.S`` (HS-2),
       ``ams_stack_checker`` (the reads are not proved), and the cover points
       ``frame_position.read`` and ``stacked_mret_commit``
   * - FRAME and PFRAME: traps that do not stack, their plain ``mret``, a
       preemption with the enable cleared, both bits carried by the frame
     - ``stack_hs1_exceptions.S`` (HS-1), ``stack_entry.S`` (PFRAME set in
       the thread), ``stack_chain.S``, and the cover points
       ``frame_moved_to_pframe``, ``pframe_restored_by_plain_mret``,
       ``pframe_restored_from_frame`` and ``stacked_mret_with_enable_clear``
   * - tail chains with stacking: a stacked ``mret`` that chains without
       reading, no chain from an ``mret`` without a frame while the enable
       is set, a chain in every cycle of the reads
     - ``stack_chain.S`` (HS-9), ``stack_chain_arrival.S``,
       ``stack_mret_sweep.S`` (HS-10), ``stack_hs3_slots.S``, and the cover
       point ``chain_cycle.chain_during_reads``
   * - frame faults: a bad base on entry and on return, PMP refusals of
       frame writes and reads, a vector fault during a stacked entry, double
       and corrected errors in frame reads, x2 and ``mscratch`` left as they
       were
     - ``stack_bad_base.S``, ``stack_hs4_pmp_frame.S`` (HS-4),
       ``stack_hs5_vector_double.S`` (HS-5), ``stack_frame_ecc.S``,
       ``stack_frame_pmp.S``, ``stack_chain_ecc.S``, ``frame_fault_*`` and
       ``vector_fault_*`` of ``ams_stack_frame_checker``, and the cover points
       ``entry_bad_base``, ``entry_write_denied``, ``entry_vector_fault``,
       ``entry_frame_fault_taken``, ``mret_bad_base``, ``mret_read_denied``,
       ``mret_double_error``, ``mret_denied_read_fault_taken``,
       ``mret_corrected_error`` and ``pframe_from_failed_frame``
   * - slots held through a stacked take and a stacked ``mret``, owed and
       taken in the cycles after, two owed at most, the frozen frame check
       cycle
     - ``stack_hs3_slots.S`` (HS-3), ``ams_slot_counter_checker`` in every
       run, the frozen cycle in ``ams_stack_checker`` and in the commit
       cycles of every stacking program (HS-6), the proof's
       ``stacked_slots_held`` and ``frame_check_frozen``, the
       ``stack_traffic_N`` programs in slot mode, and the cover points
       ``slot_phase.in_stacked_take``, ``slot_phase.in_stacked_mret``,
       ``two_slots_owed`` and ``slot_due_while_owed_taken``
   * - two slots owed at once, and a slot due while an owed one is taken,
       after a stacked ``mret`` whose reads chain in ``m + 11`` (in
       ``m + 10`` when a slot delays ``m``), at all 16 slot phases in every
       seed, with the partial restore seen by the chained handler
     - ``stack_owed_slots.S``, and the cover points ``two_slots_owed`` and
       ``slot_due_while_owed_taken``
   * - stacking against debug, slave writes and resets: a halt held back
       until the frame check, a step over a stacked ``mret``, a slave write
       into a frame word, a core reset and ``rst_ni`` during the writes and
       the reads
     - ``stack_debug.S``, ``stack_dma_frame.S`` with ``+dma_dtcm_write``,
       ``stack_core_reset_frame.S``, ``stack_core_reset_reads.S``,
       ``stack_system_reset_frame.S``, ``stack_system_reset_reads.S``
   * - stacking in random code with traffic, in the checker hart, and in a
       C handler
     - ``stack_traffic_*``, ``stack_mixed_traffic_3``,
       ``stack_float_traffic_6``, ``lockstep_stack_frame.S`` (the sequencer's
       index flipped, group 2), ``foc_stack.c`` and ``foc_stack_off.c``
       through ``make ipc``
   * - testbench models of the peripheral bus, the DMA master, the
       interrupt lines and the debug module, and the C model over DPI
     - ``dv/tb/`` and ``dv/model/``, with the checks that must fail
       (``tb_catches_*``) in ``make test-top``. QEMU stands in for Spike in
       ``make qemu-check``, which covers the ISA, BTIC and PMP programs and
       the random programs without faults

The float rows were traced from the description at the head of each program
and from the float cover points of a coverage run, every one of which was
hit, rather than by reading each program through.

The stacking rows were traced the same way, from the head of each program,
the cases of the design review that name it and the stacking cover points
(*Register stacking cover points*). Their counts are for the coverage run to
show. The programs run against the reference model alone, since QEMU has no
register stacking. The names of the stacked take's proof in these rows
(``stacked_slots_held``, ``frame_check_frozen``, ``frame_fault_*`` and
``vector_fault_*``) are checked here by their simulator forms in
``ams_stack_frame_checker``, because the proof does not close yet (*Formal
proofs*, section *Stacked interrupt entry*).

Two parts cannot be checked at the top level as the testbench stands.
Errors that fetch reads, and the timing of an ITCM scrub, leave the capture
and the corrected count unknown to the model, as above. The debug model can
raise a halt only once the cycle count is known at the first commit, so no
halt request falls in cycle 0 of a restart.

Register stacking cover points
------------------------------

The stacking programs in ``dv/tests/cases/stack/`` run in ``test-top``, and
``dv/cov/ams_stack_cover.sv`` counts what they reach. Three cover modules are
bound there: ``ams_stack_cover`` into the sequencer, ``ams_stack_csr_cover``
into the CSR file and ``ams_stack_slot_cover`` into ``ams_top``. A chain in
the first WB cycle ``m`` of a stacked ``mret`` starts no read, so the
sequencer never sees it, and the CSR file's ``chain_keeps_frame`` counts it
instead.

==================================  ============================================
point                               reached when
==================================  ============================================
``frame_position.written``          a frame write of each doubleword, DW0 to DW9
``frame_position.read``             a frame read of each doubleword
``entry_from_machine_mode``,        a stacked take from M-mode and from U-mode
``entry_from_user_mode``
``stacked_mret_commit``             a stacked ``mret`` commits
``entry_bad_base``                  a stacked take whose base fails the check
``entry_write_denied``              PMP refuses a frame write
``entry_vector_fault``              a vector fault during a stacked take
``entry_frame_fault_taken``         the frame fault is taken
``mret_bad_base``                   a stacked ``mret`` whose x2 fails the check
``mret_read_denied``                PMP refuses a frame read
``mret_double_error``,              a read fault from a double error, and from a
``mret_denied_read_fault_taken``    refusal
``mret_corrected_error``            a corrected error in a frame read
``chain_cycle.chain_during_reads``  a chain in each cycle ``m + 1`` to ``m + 11``
                                    of the reads
``chain_keeps_frame``               a stacked ``mret`` chains, in ``m`` or during
                                    its reads
``frame_moved_to_pframe``           a trap without a frame inside a stacked
                                    handler moves FRAME into PFRAME
``pframe_restored_by_plain_mret``   its ``mret`` gives FRAME back from PFRAME
``pframe_restored_from_frame``      a stacked ``mret`` restores PFRAME set
``pframe_from_failed_frame``        a failed frame leaves PFRAME set
``stacked_mret_with_enable_clear``  a stacked ``mret`` after the enable was
                                    cleared in its handler
``slot_phase.in_stacked_take``      a slot falls due in each cycle ``w`` to
                                    ``w + 10`` of a stacked take
``slot_phase.in_stacked_mret``      a slot falls due in each cycle ``m`` to
                                    ``m + 11`` of a stacked ``mret``
``two_slots_owed``                  the slot counter owes two slots
``slot_due_while_owed_taken``       a slot falls due while owed ones are taken
==================================  ============================================

Formal properties
-----------------

The proofs run under SymbiYosys at the small sizes (``BTIC_ENTRIES`` 4,
``FETCH_QUEUE_DEPTH`` 2, ``NUM_IRQ`` 8) in ``make formal``, except the
stacked take's, which runs on its own. Each property is
also written as a concurrent assertion in a bound checker, so simulations
check it at the full size. *Formal proofs* gives the tasks, their depths and
their results.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - property
     - statement
     - status
   * - ordering through the aligner and the BTIC
     - The ITCM holds symbolic contents. After any redirect, the instructions
       offered to ID follow program order from the target under the static
       rule, none lost or duplicated, across split instructions, BTIC hits
       and later redirects.
     - bounded, 7 to 9 cycles from reset depending on the task. A miss,
       the write of its fill, a hit on it and a redirect after the hit need
       13 cycles, reached by a cover but beyond the bounds.
   * - BTIC freshness
     - A packet supplied by the BTIC equals the ITCM contents at its address
       as of the last ITCM write or ``fence.i`` before the lookup in program
       order.
     - unbounded for ``ams_btic`` alone. The step from the ITCM read to the
       fill is bounded, in the fetch tasks.
   * - interrupt entry
     - From the first cycle in which a synchronized request is seen with
       interrupts enabled and its priority above the threshold and the
       current level, the handler's first instruction is in EX exactly
       10 cycles later, whatever is in flight in the TCM pipeline, a divide
       included.
     - unbounded, the request in cycle 2 for the controller alone and the
       seven cycles from the take or tail chain to the handler's issue for
       the whole hart (``formal/irq/core.sby``), whose surroundings are
       narrowed to those of ``ams_top`` and which holds the stacking enable
       and FRAME clear. ``ams_irq_entry_checker`` checks the hart's part in
       every simulation, stacked takes included.
   * - stacked interrupt entry
     - With ``mstack.EN`` set, the handler is still in EX 10 cycles after the
       request. DW k of the frame is written in the (k + 1)th cycle after the
       take at base + 8k, with the registers, ``mepc``, ``fcsr`` and the
       status word as the take left them, unless a bad base, a PMP refusal or
       a vector fault ended the frame, and a frame fault restores x2 and
       ``mscratch``.
     - not closed. The task of its own (``make formal-stack-prove``, with
       stacking free on the whole hart at the small sizes) passes its base
       case at depth 9 and fails its induction step on states that its
       helpers do not yet rule out, so it is not part of ``make formal``.
       ``ams_stack_frame_checker`` checks the same rules in every top-level
       program. The reads of a stacked ``mret`` are checked in simulation
       only.
   * - single TCM ownership
     - Each TCM grants at most one requester in every cycle, no hart request
       is granted while the hart is blocked, and nothing but the initializer
       is granted before it has finished.
     - unbounded

Mutants
-------

Thirty one-line faults were drawn with ``dv/mutants/draw.sh`` across the
units, half of them in control logic, into ``dv/mutants/mutants.tsv``. Each
row names the line, its old and new text, and the test that must catch it.
``dv/mutants/run.sh`` applies a row to a copy of the repository and runs that
test. In ``make mutants`` each row is a target of its own that waits for its
test (a unit test target or a program's result) to pass on the unmutated
tree, so rows run side by side under ``make -j``. ``run.sh`` reports the row
as killed, survived, or not judged when the mutant does not build, its line
has changed or the test fails without the mutant. A survivor gets a new test or is shown equivalent, and at most two rows are
waived, each with its reason in the test column. A row whose test column
reads ``equivalent:`` names a proof target that applies the row to its own
copy of the design, and ``run.sh`` counts the row as equivalent when that
target passes. M005, the divider abort widened to every WB redirect, is such
a row (``make formal-mutant-m005``, see *Formal proofs*).

The table is committed before any run, and later draws only add rows. When
formatting or a split of a module moves a drawn line, its row keeps the same
fault and is pointed at the same text in its new place (M018 was re-indented
by the Verible format, M004 moved when IF1 left ``ams_fetch`` for a module of
its own and again when IF3's room was built for each issue count, M005 moved
within ``ams_backend`` when its stages were split into modules of their own,
M006, M024 and M025 moved with edits above them, and M005, M011, M012, M017,
M018, M029 and M030 moved when the interrupt synchronizers left the
interrupt controller and the hart's ports were opened for the lockstep, and
M006 and M024 moved again when the BTIC miss count of a hit flushed by a
slave write was added to ``ams_wb_commit``, and M005, M006, M011, M012, M017,
M018, M023, M024, M029 and M030 moved with register stacking). A
row leaves the table only when its mutant does not build or its line is
gone, and the reason is recorded here.

=====  ==================================================================
row    reason it left
=====  ==================================================================
M007   Its line in ``ams_axi_slave_write`` was rewritten when the reads of
       partial ITCM beats were made to wait for a slot, from
       ``want_read || (want_write && slot_ok)`` to
       ``(want_read || want_write) && slot_ok``, so the text it was drawn
       on is gone.
M002   The slot counter's single held-off flop (``deferred_q``) gave way to
       a count of owed slots with register stacking, so the line it was
       drawn on is gone.
=====  ==================================================================

A row that leaves is replaced by a new draw of one row in the same unit and
of the same kind, so that the table keeps its spread. M031 replaces M007. It
was drawn with ``dv/mutants/draw.sh -n 1 slave``, which takes the slave
port's control lines first and leaves out every line already in the table,
and it drops the TCM grant from ``sched_read_gnt`` in ``ams_axi_slave``. M042
replaces M002, drawn with ``dv/mutants/draw.sh -n 1 tcm``. It inverts the
condition on the DTCM data grant in ``ams_dtcm``. The script takes a unit's
control lines first, so M042 is in control logic where M002 was in data.

The lockstep unit came after the first draw, so four rows were drawn on its
lines with ``dv/mutants/draw.sh -n 4 lockstep``, two in control logic and two
in data. Each is run against the lockstep program that reaches its line.
Two rows survived their first program and got one of their own. M034
survived ``lockstep_itcm_store``, whose fault changes only the data of the
ITCM store, and ``lockstep_itcm_address`` moves the store's address instead.
M032 survived ``lockstep_periph_store`` for the same reason.
``lockstep_periph_write`` inverts the write bit of a peripheral load in the
main side's output delay, as ``lockstep_output_delay`` does for the register
file's write enable, so that the compare sees a store with every other field
equal.

=====  ==========================================  ==========================
row    fault                                       test
=====  ==========================================  ==========================
M032   the write bit of a peripheral request is    ``lockstep_periph_write``
       no longer compared
M033   the self-test's walk flips a bit outside    ``lockstep_self_test``
       the self-test too
M034   the ITCM data address is compared only      ``lockstep_itcm_address``
       when there is no request
M035   the walk counts as complete only once it    ``lockstep_self_test``
       was already complete
=====  ==========================================  ==========================

Register stacking came after the draws too. Six rows were drawn on the
stacking sequencer's lines, three in control logic and three in data. The
script draws from every file of a unit, and the sequencer sits in
``rtl/core/`` with the rest of the back end, so we ran
``dv/mutants/draw.sh -n 6 core`` on a scratch copy whose index held only
``ams_stack.sv`` and ``ams_stack_frame.sv`` of that folder, with the table
as it stood. The rows it wrote name the real files and lines. Each row runs
against a stacking program, and M046 against its equivalence proof.

=====  ==========================================  ==========================
row    fault                                       test and result
=====  ==========================================  ==========================
M043   every frame access but the first takes      ``stack_entry``, killed by
       the new base                                ``frame_write_address``
M044   the index stays put while the frame is      ``stack_entry``, killed by
       written                                     ``frame_write_data``
M045   a frame's M and U privilege fields read     ``stack_user_entry``,
       the other way round                         killed by the model compare
M046   every frame read that arrives is marked     proved equivalent
       with a double error                         (see below)
M047   a read is still made in the cycle of a      ``stack_chain_ecc``,
       chain during the reads                      killed by the model compare
M048   the return stream's privilege flag comes    ``stack_user_entry``,
       out of reset set, so fetch checks the       killed by the model compare
       boot code as U-mode
=====  ==========================================  ==========================

M046 cannot be killed by a program. The mutated flag is read only with a read
fault, and a read fault comes from a refusal, where the flag stays clear in
both, or from a double error, where both set it. ``make formal-mutant-m046``
proves this by 1-induction on the sequencer alone: a copy with the row
applied (``formal/mutant/apply_row.sh``) runs beside the real one on the same
free inputs, and the two must agree on every output, the flag included
whenever there is a read fault, with their flops equal but for the flag. It
passes in about a minute with the bitwuzla solver, where yices and abc's
``pdr`` had not finished after several minutes.

M047 survived every stacking program written before it. The extra read in
the chain cycle changes nothing but an ECC report when that doubleword holds
a corrected error, so ``stack_chain_ecc`` chains in every cycle of the reads
over a doubleword with a corrected error and kills it (the model's compare of
``mhpmcounter5`` in the chained handler).
