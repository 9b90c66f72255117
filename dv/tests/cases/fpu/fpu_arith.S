// Every float instruction in every static rounding mode and in dynamic mode
// with each legal frm value, on operands chosen so that the modes round
// differently: ties, results just off a tie, overflow, results around the
// smallest normal number and conversions at the integer edges
#include "fpu.h"

#define OPERAND_COUNT 20

  TEST_BEGIN
  csrr a4, fcsr
  CHECK_EQ a4, 0, 2
  OPERAND_LOOP operands, OPERAND_COUNT
  csrr a4, fcsr
  CHECK_EQ a4, 0, 3
  TEST_PASS

  .section .data
  .balign 4
operands:
  // a / 3 and a third
  .word 0x3F800000, 0x40400000, 0xBEAAAAAB
  .word 0xBF800000, 0x40400000, 0x3F000000
  // 1 + half an ulp, an exact tie, and just above it
  .word 0x3F800000, 0x33800000, 0x33800000
  .word 0x3F800000, 0x33800001, 0xBF800000
  // conversion ties at 2.5, -2.5 and 3.5, and -0.5 for fcvt.wu.s
  .word 0x40200000, 0x3F000000, 0xC0200000
  .word 0xC0200000, 0xBF000000, 0x3FC00000
  .word 0x40600000, 0x2EDBE6FF, 0x40E00000
  .word 0xBF000000, 0xBF333333, 0x3F000000
  // 1.1 * 1.1 - 1.21: the fused result differs from the rounded product's
  .word 0x3F8CCCCD, 0x3F8CCCCD, 0xBF9AE148
  // 2^24 - 1 plus 1 and plus a half
  .word 0x4B7FFFFF, 0x3F800000, 0x3F000000
  // overflow of either sign
  .word 0x7F000000, 0x40000000, 0x7F000000
  .word 0xFF000000, 0x40000000, 0xBF800000
  .word 0x7F7FFFFF, 0x7F7FFFFF, 0xFF7FFFFF
  // 2^-126 times 1 - 2^-24: a tie between the largest subnormal and 2^-126
  .word 0x00800000, 0x3F7FFFFF, 0x00000000
  // (1 + 2^-23) times the largest subnormal is 2^-126 - 2^-172, tiny before
  // rounding, and not tiny after it in RNE, RUP and RMM
  .word 0x3F800001, 0x007FFFFF, 0x80000000
  .word 0x00800001, 0x3F000000, 0x00000001
  // integer edges for the conversions
  .word 0x4F000000, 0xCF000000, 0x4F800000
  .word 0x4EFFFFFF, 0x3E800000, 0xCF000001
  // signed zeros
  .word 0x80000000, 0x00000000, 0x80000000
  // pi, e and -10
  .word 0x40490FDB, 0x402DF854, 0xC1200000
