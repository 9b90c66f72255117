// Helpers for the float programs
#ifndef FPU_H
#define FPU_H

#include "ams_test.h"

// Layout must stay exactly as written, so the linker may not shorten code
.option norelax

#define FFLAGS_NX 0x01
#define FFLAGS_UF 0x02
#define FFLAGS_OF 0x04
#define FFLAGS_DZ 0x08
#define FFLAGS_NV 0x10

#define QNAN 0x7FC00000

// Every instruction with an rm field, on a1 to a3, each followed by a read
// that clears fflags, so that each result and its flags commit on their own
.macro ROUNDED_OPS mode
  fadd.s a0, a1, a2, \mode
  fsflags a4, zero
  fsub.s a0, a1, a2, \mode
  fsflags a4, zero
  fmul.s a0, a1, a2, \mode
  fsflags a4, zero
  fdiv.s a0, a1, a2, \mode
  fsflags a4, zero
  fsqrt.s a0, a1, \mode
  fsflags a4, zero
  fmadd.s a0, a1, a2, a3, \mode
  fsflags a4, zero
  fmsub.s a0, a1, a2, a3, \mode
  fsflags a4, zero
  fnmsub.s a0, a1, a2, a3, \mode
  fsflags a4, zero
  fnmadd.s a0, a1, a2, a3, \mode
  fsflags a4, zero
  fcvt.w.s a0, a1, \mode
  fsflags a4, zero
  fcvt.wu.s a0, a1, \mode
  fsflags a4, zero
  fcvt.s.w a0, a1, \mode
  fsflags a4, zero
  fcvt.s.wu a0, a1, \mode
  fsflags a4, zero
.endm

// The instructions without an rm field, on a1 and a2
.macro UNROUNDED_OPS
  fsgnj.s a0, a1, a2
  fsflags a4, zero
  fsgnjn.s a0, a1, a2
  fsflags a4, zero
  fsgnjx.s a0, a1, a2
  fsflags a4, zero
  fmin.s a0, a1, a2
  fsflags a4, zero
  fmax.s a0, a1, a2
  fsflags a4, zero
  feq.s a0, a1, a2
  fsflags a4, zero
  flt.s a0, a1, a2
  fsflags a4, zero
  fle.s a0, a1, a2
  fsflags a4, zero
  fclass.s a0, a1
  fsflags a4, zero
.endm

// Every rounding mode, static and then dynamic
.macro ALL_MODES
  ROUNDED_OPS rne
  ROUNDED_OPS rtz
  ROUNDED_OPS rdn
  ROUNDED_OPS rup
  ROUNDED_OPS rmm
  .irp mode, 0, 1, 2, 3, 4
  fsrmi \mode
  ROUNDED_OPS dyn
  .endr
  fsrmi 0
.endm

// Run ALL_MODES and UNROUNDED_OPS over a table of operand triples, then
// also with the operands rotated so that every value meets every role
.macro OPERAND_LOOP table, count
  la s2, \table
  li s3, \count
1:
  lw a1, 0(s2)
  lw a2, 4(s2)
  lw a3, 8(s2)
  ALL_MODES
  UNROUNDED_OPS
  mv t0, a1
  mv a1, a2
  mv a2, a3
  mv a3, t0
  ALL_MODES
  UNROUNDED_OPS
  addi s2, s2, 12
  addi s3, s3, -1
  bnez s3, 1b
.endm

// Result in a0 and flags must match; t6 is clobbered
.macro CHECK_RESULT value, flags, code
  fsflags a4, zero
  CHECK_EQ a0, \value, \code
  CHECK_EQ a4, \flags, \code
.endm

// Load two operands, run a two-operand instruction and check it
.macro CHECK_RR op, left, right, value, flags, code
  li a1, \left
  li a2, \right
  \op a0, a1, a2
  CHECK_RESULT \value, \flags, \code
.endm

// The same for a one-operand instruction with an rm field
.macro CHECK_R1 op, operand, mode, value, flags, code
  li a1, \operand
  \op a0, a1, \mode
  CHECK_RESULT \value, \flags, \code
.endm

// The same for fclass.s
.macro CHECK_CLASS operand, value, code
  li a1, \operand
  fclass.s a0, a1
  CHECK_RESULT \value, 0, \code
.endm

#endif
