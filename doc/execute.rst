Execute leaves
==============

The back end builds ID and EX from a small set of leaf modules: two decoders,
the register file, two ALUs, the branch comparator of pipe 0, the multiplier
and the divider. The FPU sits outside the back end (see *Back end*). All of them are plain combinational blocks or short fixed
pipelines, and none of them ever stalls. The back end decides when they run
and supplies ``en_i`` so that a frozen cycle holds them.

Decoder
-------

``ams_decoder`` turns one instruction into a ``decoded_t``. A 16-bit
instruction (``instr_i[1:0]`` not ``2'b11``) first passes through
``ams_rvc_expand``, which rewrites it as the 32-bit instruction it stands for.
The decoder proper then has a single set of field and class tables, so a
compressed instruction and its expansion give the same fields and differ only
in ``compressed``. The upper halfword of a compressed instruction is ignored.

Every field that an instruction does not use is zero. A few conventions are
worth knowing:

=================  ============================================================
field              value
=================  ============================================================
``rs1``, ``rs2``   register numbers of the format, zero when it has none. For
                   ``csrr*i`` the ``rs1`` field holds the uimm and ``rs1_en``
                   is low.
``rd_en``          ``rd`` is not ``x0``
``imm``            the sign-extended immediate of the format (I, S, B, U or
                   J), the shift amount for immediate shifts, the
                   zero-extended uimm for ``csrr*i``, and zero for fences and
                   SYSTEM instructions
``src_b_imm``      set for every ALU op that takes ``imm`` (lui, auipc,
                   OP-IMM)
=================  ============================================================

Illegal and reserved encodings give ``CLASS_ILLEGAL`` with every other field
zero except ``compressed``. On the 32-bit side this covers unknown opcodes and
funct3/funct7 values, shifts with ``imm[5]`` set, ``jalr`` with a non-zero
funct3, and every SYSTEM word with funct3 zero other than ``ecall``,
``ebreak``, ``mret`` and ``wfi`` (so ``sret``, ``uret``, ``dret`` and
``sfence.vma`` trap). ``fence`` and ``fence.i`` are accepted whatever their
other fields hold. On the compressed side the reserved forms are the all-zero
halfword and ``c.addi4spn`` with a zero immediate, ``c.lwsp`` with ``rd`` zero,
``c.jr`` with ``rs1`` zero, ``c.addi16sp`` and ``c.lui`` with a zero
immediate, shifts with ``shamt[5]`` set, ``c.subw``, ``c.addw`` and the rest
of that group, and every floating-point form. HINT encodings (``c.nop`` with
an immediate, ``c.addi`` with ``rd`` zero or a zero immediate, ``c.li``,
``c.lui``, ``c.mv``, ``c.add`` and ``c.slli`` with ``rd`` zero, and shifts
by zero) are legal and run as their base instruction. For example ``c.mv
x0, a1`` decodes as ``add x0, x0, a1`` with ``rd_en`` low.

The float instructions of Zfinx decode to ``CLASS_FPU``, or to
``CLASS_FPU_ITER`` for ``fdiv.s`` and ``fsqrt.s``, with the operation in
``fpu_op`` and the rm field as encoded in ``fpu_rm`` (zero for the ops
without one). Only a multiply-add sets ``rs3`` and ``rs3_en``, and the
single-operand forms (``fsqrt.s``, ``fclass.s``, the conversions) leave
``rs2`` zero. A format other than single, an rm of 101 or 110, ``fmv.x.w``,
``fmv.w.x``, unused funct3 and rs2 values and every other funct7 are
illegal, and so are the LOAD-FP and STORE-FP opcodes and the compressed
float loads and stores. An rm of 111 is legal here, because the check
against ``frm`` is made in ID.

CSR privilege and existence are not the decoder's business. ``ams_csr``
checks them in WB.

Register file, ALU and branch compare
-------------------------------------

``ams_regfile`` holds 31 registers in flops, reset to zero. Its five read
ports (two for each slot and one for the third operand of a float
multiply-add) are combinational and ``x0`` reads zero. A write lands at the clock
edge, so a read in the same cycle still sees the old value and the back end
bypasses the write-back itself. The two write ports must never name the same
register in one cycle, which the bound checker asserts.

``ams_alu`` computes the ten RV32I operations and ``ALU_PASSB`` for ``lui``.
Set-less-than shares the subtractor, and both right shifts use one shifter
fed with a 33-bit operand whose top bit is the sign for ``sra`` and zero for
``srl``. ``ams_branch_cmp`` gives ``taken_o`` for the six branch conditions.

Multiplier
----------

``ams_mul`` is a two-stage pipeline for ``mul``, ``mulh``, ``mulhsu`` and
``mulhu``. Its result is ready for an instruction that issues two cycles
after the multiply (use latency 2).

========  ===================================================================
stage     work
========  ===================================================================
EX        operands are extended to 33 bits with the sign or a zero, as the op
          asks, and registered at the end of EX
MEM       each operand is split into a signed 17-bit high part and an unsigned
          16-bit low part, and the four partial products are registered
WB        the partial products are added into the 64-bit product and the low
          or high word is selected, combinationally (``result_wb_o``)
========  ===================================================================

Every op is therefore one signed 33x33 multiply, so the three high forms need
no separate correction. Each partial product is at most 17x17 bits, about
1.5 ns at the slow corner, and the final add of four terms fits WB. While
``en_i`` is low every stage holds.

Divider
-------

``ams_div`` serves ``div``, ``divu``, ``rem`` and ``remu`` in exactly 18
enabled cycles for any operands. With ``start_i`` in the divide's EX cycle
``s``, ``done_o`` and ``result_o`` appear in enabled cycle ``s+17``, which is
the divide's WB cycle.

==============  =============================================================
cycle           work
==============  =============================================================
``s`` (EX)      magnitudes of both operands and three times the divisor
                magnitude, registered with the result signs
``s+1..s+16``   one radix-4 iteration each, 16 in all
``s+17`` (WB)   the quotient or remainder gets its sign back; ``done_o`` high
==============  =============================================================

Each iteration shifts the next two dividend bits into the partial remainder
and subtracts one, two and three times the divisor in parallel. The largest
multiple that does not borrow gives the quotient digit and the new partial
remainder. Three times the divisor is formed once in EX as
``b + 2b`` (or ``~b + 2~b + 3`` for a negative divisor) in one carry-save add,
so that EX holds a single adder stage.

The RISC-V special cases need no extra path. With a zero divisor every digit
is 3, so the quotient is all ones, and the partial remainder register ends up
holding the dividend's magnitude. The quotient sign fix is suppressed for a
zero divisor and the remainder takes the dividend's sign, so the results are
``-1`` and ``a``. For ``-2^31 / -1`` the unsigned quotient is ``2^31``, which
is ``-2^31`` as a word, and the remainder is 0.

``en_i`` low holds all state and does not count. ``abort_i`` in an enabled
cycle drops the divide in flight and returns the divider to idle. It wins
over ``start_i`` in the same cycle. ``busy_o`` is high from ``s+1`` through
the done cycle.

Verification
------------

``make test-decoder`` assembles the sources in ``dv/tests/cases/decoder``.
One holds every compressed form with many operand values next to the 32-bit
instruction it stands for, and the testbench checks that both decode to the
same fields. The other holds every RV32IM, Zicsr and Zifencei instruction.
All 32-bit words, and 100,000 random ones per seed, are compared with a
mask-and-match reference decode in the testbench, and all 49,152 compressed
encodings are swept for legality.

``make test-muldiv`` runs the multiplier and the divider against the
testbench's own arithmetic over every pair of corner operands (zero, one,
minus one, the extreme integers, powers of two and their neighbours) and
random operands, with random enable gaps. The divider's ``done_o`` is
checked in every cycle, and a divide is aborted in each of its cycles and
followed by a fresh one. The bound checkers ``ams_*_checker`` are on in both
tests.
