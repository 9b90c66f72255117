// Transfer costs: predicted-taken with a BTIC miss 2, mispredict and jalr 4
#include "timing.h"

  TEST_BEGIN
  T_SETUP

  // jal: target three cycles after the jal
  T_START
  jal zero, 1f
  TARGET_AT 0
1:
  T_CHECK 4, 2

  T_START
  c.j 1f
  TARGET_AT 0
1:
  T_CHECK 4, 3

  T_START
  jal ra, 1f
  TARGET_AT 0
1:
  T_CHECK 4, 4

  T_START
  c.jal 1f
  TARGET_AT 0
1:
  T_CHECK 4, 5

  // Backward branch, taken as predicted
  T_START
  j 2f
1:
  T_CHECK 7, 6
  j 3f
2:
  beq zero, zero, 1b
3:

  // Forward branch taken: mispredict
  T_START
  beq zero, zero, 1f
  TARGET_AT 0
1:
  T_CHECK 6, 7

  // Backward branch not taken: mispredict, the fall-through follows
  j 4f
1:
  TEST_FAIL 8
4:
  T_START
  j 2f
  TARGET_AT 0
2:
  bne zero, zero, 1b
  T_CHECK 9, 9

  // Forward branch not taken, as predicted: no cost, and it pairs
  T_START
  bne zero, zero, branch_fail
  T_CHECK 2, 10

  T_START
  bne zero, zero, branch_fail
  addi a0, a1, 1
  addi a2, a3, 1
  addi a4, a5, 1
  T_CHECK 3, 11

  // jalr in its forms
  la t0, 1f
  T_START
  jalr zero, 0(t0)
  TARGET_AT 0
1:
  T_CHECK 6, 12

  la t0, 1f
  T_START
  c.jr t0
  TARGET_AT 0
1:
  T_CHECK 6, 13

  la t0, 1f
  T_START
  c.jalr t0
  TARGET_AT 0
1:
  T_CHECK 6, 14

  // The link of a jalr is ready at its target
  la t0, 1f
  T_START
  jalr ra, 0(t0)
  TARGET_AT 0
1:
  addi a0, ra, 0
  T_CHECK 7, 15

  // jalr waits for its base register like any other reader
  la t1, 1f
  T_START
  addi t0, t1, 0
  jalr zero, 0(t0)
  TARGET_AT 0
1:
  T_CHECK 7, 16

  la t1, 1f
  sw t1, 0(s2)
  T_START
  lw t0, 0(s2)
  jalr zero, 0(t0)
  TARGET_AT 0
1:
  T_CHECK 8, 17

  // Compressed conditional branches follow the same rule
  li a0, 0
  T_START
  c.beqz a0, 1f
  TARGET_AT 0
1:
  T_CHECK 6, 18

  li a0, 1
  T_START
  c.bnez a0, 1f
  c.beqz a0, 2f
2:
  TEST_FAIL 22
  TARGET_AT 0
1:
  T_CHECK 6, 19

  // Loop of the timing page: six cycles for the first pass, which misses the
  // BTIC, four for each later pass, which hits it, and the last, not-taken
  // branch is a mispredict
  addi a2, s2, 32
  li a3, 4
  li a1, 0
  T_START
1:
  lw a0, 0(a2)
  addi a2, a2, 4
  add a1, a1, a0
  addi a3, a3, -1
  bnez a3, 1b
  T_CHECK 23, 20
  CHECK_EQ a1, 0x2a2a2a2a, 21

  TEST_PASS

branch_fail:
  TEST_FAIL 98

  T_BUFFERS
