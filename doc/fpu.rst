Floating-point unit
===================

The FPU gives the hart the single-precision instructions of Zfinx, which
read and write the integer registers. It sits in ``ams_core`` beside the back
end as a unit of its own (``ams_fpu``, laid out on its own), and the back end
decodes the instructions, reads their operands through its bypass, and writes
their results through its register-file ports. What software sees is in
*Interface specification*, section *Floating point*, and the costs in
*Timing*, section *Float instructions*.

Every instruction except ``fdiv.s`` and ``fsqrt.s`` goes through one fused
multiply-add datapath of three stages that run in step with EX, MEM and WB.
So every one of them has the multiply's use latency of 2, they come out one a
cycle in program order, and a result is as precise as an integer one: it is
written in WB when its instruction commits, or dropped with it. ``fdiv.s`` and
``fsqrt.s`` run in an iterative unit with the integer divider's handshake and
its count of 18 cycles.

The three stages
----------------

========  ===========================================================  ================
stage     work                                                         module
========  ===========================================================  ================
EX        unpack and classify both multiplicands and the addend,       ``ams_fpu_unpack``,
          normalize a subnormal multiplicand, radix-4 Booth product    ``ams_fpu_normalize``,
          reduced to carry-save form, addend aligned into the sum      ``ams_fpu_mul_tree``,
          window with a sticky bit, special cases and the results      ``ams_fpu_align``,
          that need no rounding (compare group)                        ``ams_fpu_special``,
                                                                       ``ams_fpu_compare``
MEM       3:2 row of product and addend, the 77-bit add with and       ``ams_fpu_add``,
          without carry in, magnitude, exact leading-zero count,       ``ams_fpu_lzc``,
          rounding of a conversion to integer                          ``ams_fpu_to_int``
WB        normalize shift with the subnormal clamp, round in the       ``ams_fpu_round``
          instruction's mode, overflow and underflow, pack, and the
          select between the rounded result and the direct one
========  ===========================================================  ================

The sum window is 77 bits. The exponent difference places the addend in it,
clamped at both ends: an addend far below the product leaves only its sticky
bit, and one far above it leaves the product in the sticky bit. The Booth
rows are as wide as the window and carry their sign extension in one constant
row, so the adder sees the exact product modulo 2^77 and can add a negated
addend without a separate sign step. We count the leading zeros of the sum
exactly after the adder rather than anticipating them beside it. That is the
design, not a shortcut: MEM has close to a nanosecond of slack at the slow
corner, and an exact count spares WB the one-bit correction that an
anticipator's count would need.

Addition and subtraction are a product with 1.0. ``fmul.s`` has no addend at
all rather than a +0 addend, because a zero product plus +0 would change the
sign of the result in RDN. The conversions from integer place the integer at
the top of the window and go through the normalize and round of WB. The
conversions to integer use the aligner in EX and a 32-bit rounder with the
saturation table in MEM, and their result travels to WB with the other
direct results.

The sign of an exact zero sum follows the rule of the interface page. A
subnormal multiplicand is normalized in EX before the product, so a
cancelling addend never leaves significant bits below the window.

Divide and square root
----------------------

``ams_fpu_divsqrt`` has the state machine of the integer divider, so it is
done 17 moving cycles after its start for every operand, zeros, infinities
and NaNs included. The start cycle registers the operands. The first
iteration cycle normalizes subnormal operands and settles the special cases,
the second forms three times the divisor, and 13 restoring radix-4 steps then
give a 26-bit quotient or root with an exact remainder, using three parallel
31-bit subtractions a step that divide and square root share. The last
iteration cycle aligns the result for rounding, with the right shift of a
subnormal result, and the done cycle rounds and packs. An abort returns the
unit to idle at once, and the back end issues the instruction again from the
start after the interrupt or trap returns.

Flags and rounding mode
-----------------------

The unit returns each result with its five flags. The back end ORs them into
``fflags`` in the WB cycle of the instruction's commit, so a flushed
instruction leaves none. EX replaces the dynamic rounding mode by ``frm`` as
it hands the op to the unit, and ID checks the same ``frm`` for the reserved
modes. The issue rule of the timing page keeps every write of ``frm`` out of
EX, MEM and WB while a dynamic-mode op waits to issue, so both see the value
that every older instruction has left.

Checkers
--------

``ams_fpu_checker`` asserts that a result reaches WB exactly two moving cycles
after its op was in EX, that a result and its flags are known when valid, and
that the rounding mode is one of the five. ``ams_fpu_divsqrt_checker``
asserts that the iterative unit is done exactly 17 moving cycles after a
start that was not aborted, busy from the start until done, idle after an
abort, and never started while busy.
