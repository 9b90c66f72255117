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

==============================  ================================================
file                            contents
==============================  ================================================
``dv/tb/ams_tb.sv``             clock, resets, program loading, fault
                                injection, reset scenarios, commit check
``dv/tb/ams_tb_pkg.sv``         DPI imports of the model, the check-bit
                                encoder, TCM placement of a byte address
``dv/tb/ams_tb_axi_responder.sv``  peripheral bus model on the AXI master port
``dv/tb/run_program.sh``        runs one program and writes its result line
``dv/tb/summarize.sh``          summary against the known-failure list
``dv/tb/tb.mk``                 make targets
==============================  ================================================

The interrupt inputs, the slave port and the debug inputs are held idle
because the units behind them are not built yet. The peripheral bus model
on the master port is described under *Peripheral bus* below.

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
from random contents.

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
marks as unpredictable (the slot counter, the error captures and the event
counters of corrected errors and slave slots) is not compared, and neither are
the instruction bits of an instruction access fault, which have no defined
value. A lane 1 without a lane 0, an unknown valid bit, and a predicted commit
that has not come by its cycle are errors as well. The testbench also checks,
independently of the model, that the model commits the first instruction in
cycle 6 (issue in cycle 3).

The run ends when the design commits the store that the model reports as the
end of the program. The value stored to ``tohost`` must be 1. A run that
reaches ``+max_cycles`` (300,000 by default) without it ends with ``$fatal``.
A mismatch is an ``$error`` that names the program, the cycle, the pc, the
field and both values, and after ``+max_errors`` (10) errors the run stops.

Run options
~~~~~~~~~~~

=============================  ====================================================
plusarg                        effect
=============================  ====================================================
``+hex=PATH``                  program image (required)
``+hart_id=N``                 ``hart_id_i``, hexadecimal, 0 by default
``+flip=A:B[,A:B...]``         invert bit ``B`` (0 to 71) of the TCM word holding
                               byte address ``A``
``+double=A[,A...]``           invert two data bits of the byte at ``A`` and mark
                               the word uncorrectable in the model
``+core_reset_at=N``           assert ``core_rst_ni`` alone ``N`` cycles after the
                               hart's reset release, for ``+core_reset_len``
                               cycles (4); the program reruns from the TCM
                               contents and a fresh model follows it
``+sys_reset_at=N``            assert ``rst_ni`` alone at that point, for
                               ``+sys_reset_len`` cycles (4); the core reset is
                               then asserted too, the initializer runs, the
                               program is loaded again and the hart restarts
``+preload``                   release the hart together with ``rst_ni`` and write
                               the image again at every falling edge until the
                               first commit, so the first fetch comes right
                               behind the initializer (no ``+flip`` or
                               ``+double`` with it)
``+start_offset=N``            require cycle 0 to lie ``N`` cycles after the first
                               edge that sees the core reset release
``+dump=A:N[,...]``            print ``N`` words from address ``A`` at the end
``+trace``                     print every commit
``+periph_latency=N``          cycles from a bus address to its response (2)
``+periph_mem=B:L``            peripheral memory from ``B`` to ``L`` (hexadecimal)
``+periph_slverr=B:L``         addresses that answer SLVERR
``+periph_decerr=B:L``         addresses that answer DECERR inside the memory
``+periph_off``                the model leaves the master port out
=============================  ====================================================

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
                                   ``fence`` and ``wfi`` issue alone; ``jal`` in slot B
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
``hart_start_offset``           cycle 0 lies one cycle after the first edge that sees the
                                core reset release
``hart_id``                     ``hart_id_i`` is sampled at the hart start and again after a
                                core reset
==============================  ============================================================

After a core reset the hart fetches in the first cycle it is out of reset, and
with ``+preload`` it does so in the first cycle after the initializer. These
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
==============================  ============================================================

The random programs ``random_periph_3``, ``_6``, ``_9`` and ``_12`` mix
peripheral loads and stores into the random code, with a latency of 1 to 8
cycles from the seed, and ``random_periph_fault_5`` and ``_10`` add SLVERR,
DECERR and misaligned ones. ``tb_catches_bus_latency`` tells the model one
cycle more than the responder's latency and must see the responses come
early.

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

The ISA programs (``dv/tests/cases/isa/``) and the random programs come with
the model, and ``test-top`` runs them as well.

Running
-------

=========================================  ==================================================
command                                    what it does
=========================================  ==================================================
``make test-top``                          every timing, ISA, reset and random program and
                                           the FOC step; a line a program, then
                                           ``N passed, M failed``
``make run-top PROGRAM=name``              one program
``make ipc``                               FOC run and its IPC against the 1.25 target
``make tb-verilator``                      the same testbench built by Verilator
``make coverage-build``                    the Verilator build with line and user coverage
=========================================  ==================================================

``test-top`` writes one result file a program under ``build/tb/run/``, next
to a log for every seed, so ``make -j`` runs programs side by side. A failure
listed in ``dv/tb/known_failures.txt`` is reported with its reason but does
not fail the target, and a listed program that passes is pointed out.

Results
-------

Measured with the design as committed when this page was last changed.

======================  =========================================================
target                  result
======================  =========================================================
``make test-top``       111 passed, 0 failed, with the peripheral programs,
                        the peripheral random programs and
                        ``tb_catches_bus_latency``
``make ipc``            2725 instructions in 2088 cycles over 16 steps, IPC
                        1.305, above the 1.25 target. The steps hold 2 BTIC
                        misses and 19 mispredicts or ``jalr``, which are the
                        16 returns and the branch of the 3 steps that reach
                        a limit
``make tb-verilator``   builds, and the timing programs run in it
======================  =========================================================

No debug program exists yet, because that unit is not built.
