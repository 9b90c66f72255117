// A store next to a trapping instruction: it writes only when it is the older
#include "timing.h"

// Resume at label after the next trap
.macro RESUME_AT label
  la s7, \label
.endm

  TEST_BEGIN
  T_SETUP
  la t0, resume_handler
  csrw mtvec, t0
  li a1, 0x11110000
  li a2, 0x22220000

  // The older ecall traps while the store is in MEM: no write
  sw zero, 0(s2)
  RESUME_AT 1f
  ecall
  sw a1, 0(s2)
  TEST_FAIL 2
1:
  lw a0, 0(s2)
  CHECK_EQ a0, 0, 3

  // The older misaligned load traps while the store is in MEM
  sw zero, 8(s2)
  RESUME_AT 1f
  lw a0, 1(s2)
  sw a1, 8(s2)
  TEST_FAIL 4
1:
  lw a0, 8(s2)
  CHECK_EQ a0, 0, 5

  // The older illegal instruction traps while the store is in MEM
  sw zero, 16(s2)
  RESUME_AT 1f
  .word 0x0000000b
  sw a1, 16(s2)
  TEST_FAIL 6
1:
  lw a0, 16(s2)
  CHECK_EQ a0, 0, 7

  // The store is older than the ecall: it writes
  sw zero, 24(s2)
  RESUME_AT 1f
  sw a2, 24(s2)
  ecall
  TEST_FAIL 8
1:
  lw a0, 24(s2)
  CHECK_REG a0, a2, 9

  // The store is older than a misaligned load
  sw zero, 32(s2)
  RESUME_AT 1f
  sw a2, 32(s2)
  lw a0, 2(s2)
  TEST_FAIL 10
1:
  lw a0, 32(s2)
  CHECK_REG a0, a2, 11

  // A store in slot A with an ALU operation in slot B, then an ecall
  sw zero, 40(s2)
  li a3, 0
  RESUME_AT 1f
  sw a2, 40(s2)
  addi a3, a3, 1
  ecall
  TEST_FAIL 12
1:
  lw a0, 40(s2)
  CHECK_REG a0, a2, 13
  CHECK_EQ a3, 1, 14

  // A misaligned store writes nothing, and the store behind it is flushed
  sw zero, 48(s2)
  sw zero, 52(s2)
  sw zero, 56(s2)
  RESUME_AT 1f
  sw a1, 50(s2)
  sw a2, 56(s2)
  TEST_FAIL 15
1:
  lw a0, 48(s2)
  CHECK_EQ a0, 0, 16
  lw a0, 52(s2)
  CHECK_EQ a0, 0, 17
  lw a0, 56(s2)
  CHECK_EQ a0, 0, 18

  // The same next to ITCM: the flushed store must not write there either
  lw a4, 0(s3)
  RESUME_AT 1f
  ecall
  sw a1, 0(s3)
  TEST_FAIL 19
1:
  lw a0, 0(s3)
  CHECK_REG a0, a4, 20

  TEST_PASS

  .balign 4
resume_handler:
  csrw mepc, s7
  mret

  T_BUFFERS
