// Special operands through every instruction and rounding mode: signed
// zeros, infinities, quiet and signaling NaNs, subnormal inputs and results,
// overflow and underflow, then the results that the arithmetic rules fix
// outright: the fcvt saturation table, fmin and fmax on NaNs and zeros,
// compares on NaNs, the ten classes and canonical NaNs
#include "fpu.h"

#define OPERAND_COUNT 21

#define SNAN 0x7FA00000
#define NEG_SNAN 0xFF800001
#define PAYLOAD_QNAN 0x7FC01234
#define NEG_QNAN 0xFFC00000
#define PLUS_INF 0x7F800000
#define MINUS_INF 0xFF800000
#define MINUS_ZERO 0x80000000
#define ONE 0x3F800000
#define MINUS_ONE 0xBF800000

  TEST_BEGIN
  OPERAND_LOOP operands, OPERAND_COUNT

  // fcvt saturation, NaN of either kind and sign included
  CHECK_R1 fcvt.w.s, MINUS_INF, rne, 0x80000000, FFLAGS_NV, 10
  CHECK_R1 fcvt.w.s, PLUS_INF, rne, 0x7FFFFFFF, FFLAGS_NV, 11
  CHECK_R1 fcvt.w.s, QNAN, rne, 0x7FFFFFFF, FFLAGS_NV, 12
  CHECK_R1 fcvt.w.s, NEG_SNAN, rtz, 0x7FFFFFFF, FFLAGS_NV, 13
  CHECK_R1 fcvt.w.s, 0x4F000000, rne, 0x7FFFFFFF, FFLAGS_NV, 14
  CHECK_R1 fcvt.w.s, 0xCF000000, rne, 0x80000000, 0, 15
  CHECK_R1 fcvt.w.s, 0xCF000001, rup, 0x80000000, FFLAGS_NV, 16
  CHECK_R1 fcvt.wu.s, MINUS_INF, rne, 0, FFLAGS_NV, 17
  CHECK_R1 fcvt.wu.s, PLUS_INF, rne, 0xFFFFFFFF, FFLAGS_NV, 18
  CHECK_R1 fcvt.wu.s, NEG_QNAN, rne, 0xFFFFFFFF, FFLAGS_NV, 19
  CHECK_R1 fcvt.wu.s, SNAN, rdn, 0xFFFFFFFF, FFLAGS_NV, 20
  CHECK_R1 fcvt.wu.s, 0x4F800000, rne, 0xFFFFFFFF, FFLAGS_NV, 21
  CHECK_R1 fcvt.wu.s, 0x4F7FFFFF, rne, 0xFFFFFF00, 0, 22
  CHECK_R1 fcvt.wu.s, 0xBE99999A, rtz, 0, FFLAGS_NX, 23
  CHECK_R1 fcvt.wu.s, 0xBE99999A, rdn, 0, FFLAGS_NV, 24
  CHECK_R1 fcvt.wu.s, MINUS_ONE, rtz, 0, FFLAGS_NV, 25
  CHECK_R1 fcvt.wu.s, MINUS_ZERO, rne, 0, 0, 26
  CHECK_R1 fcvt.w.s, 0x40200000, rmm, 3, FFLAGS_NX, 27
  CHECK_R1 fcvt.w.s, 0xC0200000, rne, -2, FFLAGS_NX, 28
  CHECK_R1 fcvt.s.w, 0, rdn, 0, 0, 29
  CHECK_R1 fcvt.s.wu, 0xFFFFFFFF, rtz, 0x4F7FFFFF, FFLAGS_NX, 30
  CHECK_R1 fcvt.s.w, 0x80000000, rne, 0xCF000000, 0, 31

  // fmin and fmax: -0 below +0, a single NaN gives the other operand, two
  // give the canonical NaN, and only a signaling one raises NV
  CHECK_RR fmin.s, MINUS_ZERO, 0, MINUS_ZERO, 0, 40
  CHECK_RR fmin.s, 0, MINUS_ZERO, MINUS_ZERO, 0, 41
  CHECK_RR fmax.s, MINUS_ZERO, 0, 0, 0, 42
  CHECK_RR fmax.s, 0, MINUS_ZERO, 0, 0, 43
  CHECK_RR fmin.s, PAYLOAD_QNAN, ONE, ONE, 0, 44
  CHECK_RR fmax.s, MINUS_ONE, NEG_QNAN, MINUS_ONE, 0, 45
  CHECK_RR fmin.s, SNAN, ONE, ONE, FFLAGS_NV, 46
  CHECK_RR fmax.s, MINUS_INF, NEG_SNAN, MINUS_INF, FFLAGS_NV, 47
  CHECK_RR fmin.s, PAYLOAD_QNAN, NEG_QNAN, QNAN, 0, 48
  CHECK_RR fmax.s, SNAN, PAYLOAD_QNAN, QNAN, FFLAGS_NV, 49
  CHECK_RR fmin.s, NEG_SNAN, SNAN, QNAN, FFLAGS_NV, 50

  // Compares: +0 equals -0, feq raises NV on signaling NaNs only, flt and
  // fle on every NaN
  CHECK_RR feq.s, 0, MINUS_ZERO, 1, 0, 60
  CHECK_RR fle.s, MINUS_ZERO, 0, 1, 0, 61
  CHECK_RR flt.s, MINUS_ZERO, 0, 0, 0, 62
  CHECK_RR feq.s, QNAN, QNAN, 0, 0, 63
  CHECK_RR feq.s, SNAN, ONE, 0, FFLAGS_NV, 64
  CHECK_RR flt.s, ONE, QNAN, 0, FFLAGS_NV, 65
  CHECK_RR fle.s, NEG_QNAN, ONE, 0, FFLAGS_NV, 66
  CHECK_RR flt.s, MINUS_INF, PLUS_INF, 1, 0, 67

  // The ten classes
  CHECK_CLASS MINUS_INF, 0x001, 70
  CHECK_CLASS MINUS_ONE, 0x002, 71
  CHECK_CLASS 0x807FFFFF, 0x004, 72
  CHECK_CLASS MINUS_ZERO, 0x008, 73
  CHECK_CLASS 0, 0x010, 74
  CHECK_CLASS 0x00000001, 0x020, 75
  CHECK_CLASS 0x00800000, 0x040, 76
  CHECK_CLASS PLUS_INF, 0x080, 77
  CHECK_CLASS NEG_SNAN, 0x100, 78
  CHECK_CLASS PAYLOAD_QNAN, 0x200, 79
  CHECK_CLASS SNAN, 0x100, 80

  // Canonical NaNs and the invalid operations
  CHECK_RR fadd.s, PAYLOAD_QNAN, ONE, QNAN, 0, 90
  CHECK_RR fmul.s, NEG_SNAN, ONE, QNAN, FFLAGS_NV, 91
  CHECK_RR fsub.s, PLUS_INF, PLUS_INF, QNAN, FFLAGS_NV, 92
  CHECK_RR fmul.s, 0, MINUS_INF, QNAN, FFLAGS_NV, 93
  CHECK_RR fdiv.s, MINUS_ZERO, 0, QNAN, FFLAGS_NV, 94
  CHECK_RR fdiv.s, PLUS_INF, MINUS_INF, QNAN, FFLAGS_NV, 95
  CHECK_RR fdiv.s, MINUS_ONE, 0, MINUS_INF, FFLAGS_DZ, 96
  CHECK_RR fdiv.s, ONE, MINUS_ZERO, MINUS_INF, FFLAGS_DZ, 97
  CHECK_R1 fsqrt.s, MINUS_ONE, rne, QNAN, FFLAGS_NV, 98
  CHECK_R1 fsqrt.s, MINUS_ZERO, rne, MINUS_ZERO, 0, 99
  CHECK_R1 fsqrt.s, MINUS_INF, rne, QNAN, FFLAGS_NV, 100
  li a1, 0
  li a2, PLUS_INF
  li a3, PAYLOAD_QNAN
  fmadd.s a0, a1, a2, a3
  CHECK_RESULT QNAN, FFLAGS_NV, 101
  li a1, ONE
  li a2, ONE
  li a3, SNAN
  fnmadd.s a0, a1, a2, a3
  CHECK_RESULT QNAN, FFLAGS_NV, 102

  // Signed zeros: x - x is -0 in RDN only, and the product of -1 and +0 is
  // -0 in every mode
  li a1, ONE
  fsub.s a0, a1, a1, rdn
  CHECK_RESULT MINUS_ZERO, 0, 110
  fsub.s a0, a1, a1, rup
  CHECK_RESULT 0, 0, 111
  li a1, MINUS_ONE
  li a2, 0
  fmul.s a0, a1, a2, rne
  CHECK_RESULT MINUS_ZERO, 0, 112
  fmul.s a0, a1, a2, rup
  CHECK_RESULT MINUS_ZERO, 0, 113
  li a3, 0
  fmadd.s a0, a1, a2, a3, rne
  CHECK_RESULT 0, 0, 114
  fmadd.s a0, a1, a2, a3, rdn
  CHECK_RESULT MINUS_ZERO, 0, 115
  li a3, MINUS_ZERO
  fmadd.s a0, a1, a2, a3, rup
  CHECK_RESULT MINUS_ZERO, 0, 116
  fnmsub.s a0, a1, a2, a3, rne
  CHECK_RESULT 0, 0, 117
  fcvt.s.w a0, zero, rdn
  CHECK_RESULT 0, 0, 118

  // Overflow by mode: infinity, or the largest finite number toward zero
  CHECK_RR fmul.s, 0x7F000000, 0x40000000, PLUS_INF, FFLAGS_OF | FFLAGS_NX, 120
  li a1, 0x7F000000
  li a2, 0x40000000
  fmul.s a0, a1, a2, rtz
  CHECK_RESULT 0x7F7FFFFF, FFLAGS_OF | FFLAGS_NX, 121
  fmul.s a0, a1, a2, rdn
  CHECK_RESULT 0x7F7FFFFF, FFLAGS_OF | FFLAGS_NX, 122
  fmul.s a0, a1, a2, rmm
  CHECK_RESULT PLUS_INF, FFLAGS_OF | FFLAGS_NX, 123
  li a2, 0xC0000000
  fmul.s a0, a1, a2, rup
  CHECK_RESULT 0xFF7FFFFF, FFLAGS_OF | FFLAGS_NX, 124
  fmul.s a0, a1, a2, rdn
  CHECK_RESULT MINUS_INF, FFLAGS_OF | FFLAGS_NX, 125

  // Tininess after rounding: 2^-126 - 2^-172 rounds to 2^-126 without UF in
  // RNE, and to the largest subnormal with UF in RTZ. An exact subnormal
  // result raises nothing.
  li a1, 0x3F800001
  li a2, 0x007FFFFF
  fmul.s a0, a1, a2, rne
  CHECK_RESULT 0x00800000, FFLAGS_NX, 130
  fmul.s a0, a1, a2, rtz
  CHECK_RESULT 0x007FFFFF, FFLAGS_UF | FFLAGS_NX, 131
  fmul.s a0, a1, a2, rup
  CHECK_RESULT 0x00800000, FFLAGS_NX, 132
  li a1, 0x00800000
  li a2, 0x3F000000
  fmul.s a0, a1, a2, rne
  CHECK_RESULT 0x00400000, 0, 133
  li a1, 0x00000001
  fmul.s a0, a1, a2, rne
  CHECK_RESULT 0, FFLAGS_UF | FFLAGS_NX, 134
  fmul.s a0, a1, a2, rup
  CHECK_RESULT 0x00000001, FFLAGS_UF | FFLAGS_NX, 135
  fmul.s a0, a1, a2, rmm
  CHECK_RESULT 0x00000001, FFLAGS_UF | FFLAGS_NX, 136
  li a2, 0x00000001
  fadd.s a0, a1, a2
  CHECK_RESULT 0x00000002, 0, 137

  csrr a4, fcsr
  CHECK_EQ a4, 0, 150
  TEST_PASS

  .section .data
  .balign 4
operands:
  .word 0x00000000, MINUS_ZERO, 0x00000000
  .word MINUS_ZERO, MINUS_ZERO, MINUS_ZERO
  .word PLUS_INF, MINUS_INF, PLUS_INF
  .word PLUS_INF, 0x00000000, QNAN
  .word 0x00000000, PLUS_INF, MINUS_INF
  .word QNAN, ONE, MINUS_ONE
  .word PAYLOAD_QNAN, NEG_SNAN, 0x40000000
  .word SNAN, NEG_QNAN, 0x00000000
  .word 0x7F800001, MINUS_ZERO, PLUS_INF
  .word ONE, 0x00000000, MINUS_ZERO
  .word MINUS_ONE, MINUS_ZERO, 0x00000000
  .word 0x00000001, 0x80000001, 0x3F000000
  .word 0x007FFFFF, 0x00000001, 0x00800000
  .word 0x00400000, 0x4B000000, 0x80400000
  .word 0x7F7FFFFF, 0x3F800001, 0x7F7FFFFF
  .word 0xFF7FFFFF, 0x40000000, 0x7F7FFFFF
  .word 0x0D800000, 0x0D800000, 0x00000000
  .word 0xCF000000, 0xCF000001, 0x4F800000
  .word 0x4F7FFFFF, MINUS_ONE, 0xBE99999A
  .word PLUS_INF, PLUS_INF, MINUS_INF
  .word MINUS_INF, ONE, QNAN
