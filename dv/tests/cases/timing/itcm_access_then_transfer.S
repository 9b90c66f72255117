// ITCM data accesses next to transfers: frozen cycles add to the branch cost
#include "timing.h"

  TEST_BEGIN
  T_SETUP
  li a0, 0x5eed5eed

  // ITCM load paired with a jal
  T_START
  lw a1, 0(s3)
  jal zero, 1f
  TARGET_AT 0
1:
  T_CHECK 5, 2

  // ITCM load, then a jal in the next cycle
  T_START
  lw a1, 0(s3)
  addi a2, a3, 1
  jal zero, 1f
  TARGET_AT 2
1:
  T_CHECK 6, 3

  // ITCM load, then a backward branch taken as predicted
  T_START
  lw a1, 0(s3)
  j 2f
  TARGET_AT 4
1:
  T_CHECK 8, 4
  j 3f
2:
  beq zero, zero, 1b
3:

  // ITCM store paired with a jalr: the store redirects from WB, the jalr
  // issues again 7 cycles after it and then costs its own 4
  la t0, 1f
  T_START
  sw a0, 8(s3)
  jalr zero, 0(t0)
  TARGET_AT 6
1:
  T_CHECK 13, 5

  // ITCM store paired with a mispredicted branch, refetched the same way
  T_START
  sw a0, 12(s3)
  beq zero, zero, 1f
  TARGET_AT 0
1:
  T_CHECK 13, 6

  // ITCM load paired with a mispredicted branch
  T_START
  lw a1, 0(s3)
  beq zero, zero, 1f
  TARGET_AT 2
1:
  T_CHECK 7, 7

  // A mispredicted branch in slot A kills the ITCM store in slot B: no
  // frozen cycle and no write
  lw a2, 16(s3)
  addi a4, a5, 1
  addi a4, a5, 2
  addi a4, a5, 3
  T_START
  beq zero, zero, 1f
  sw a0, 16(s3)
  TARGET_AT 0
1:
  T_CHECK 6, 8
  lw a3, 16(s3)
  CHECK_REG a2, a3, 9

  // The same for an ITCM load
  T_START
  beq zero, zero, 1f
  lw a1, 20(s3)
  TARGET_AT 0
1:
  T_CHECK 6, 10

  lw a1, 8(s3)
  CHECK_REG a0, a1, 11
  lw a1, 12(s3)
  CHECK_REG a0, a1, 12

  TEST_PASS

  T_BUFFERS
