// A divide followed by ITCM table loads: fetch must not fall behind issue
#include "timing.h"

  TEST_BEGIN
  T_SETUP
  li a1, 1000
  li a2, 7

  // Eight loads in a row, two issue between each pair of frozen cycles
  T_START
  div a0, a1, a2
  lw a3, 0(s3)
  lw a4, 4(s3)
  lw a5, 8(s3)
  lw a6, 12(s3)
  lw a7, 16(s3)
  lw t0, 20(s3)
  lw t1, 24(s3)
  lw t2, 28(s3)
  T_CHECK 36, 2
  CHECK_EQ t2, 0x88888888, 3

  // Table lookup loop with a divide in every iteration: 27 cycles for the
  // first pass (BTIC miss), 25 for the next two (hit), 29 for the last
  // (mispredict)
  li t1, 4
  li a1, 1000
  T_START
1:
  div a0, a1, a2
  lw a3, 0(s3)
  lw a4, 4(s3)
  add a5, a3, a4
  addi t1, t1, -1
  bnez t1, 1b
  T_CHECK 107, 4
  CHECK_EQ a5, 0x33333333, 5

  TEST_PASS

  T_BUFFERS
