// One bit flipped in the checker hart's FPU pipeline while a stream of
// dependent float ops keeps every stage busy. The op carrying the bit writes
// a wrong result, so the error rises at the register-file write port alone.
// tb-args: +lockstep_fault=fpu:1:41:150 +lockstep_expect=80
#include "../lockstep/lockstep.h"
#include "fpu.h"

  TEST_BEGIN
  li a0, 0x3F800000
  li a1, 0x3F8CCCCD
  li a2, 0x3E000000
  li a3, 0
  .rept 48
  fmadd.s a0, a1, a2, a0
  fadd.s a3, a3, a1
  fmul.s a4, a0, a1
  addi a5, a5, 1
  .endr
  TEST_PASS
