# Conditional branches both ways and in both directions, jal and jalr with links
#include "ams_test.h"

TEST_BEGIN
  li s0, 0
  li a0, -1
  li a1, 1

  # forward branches, taken and not taken
  beq a0, a1, bad
  bne a0, a0, bad
  blt a1, a0, bad
  bge a0, a1, bad
  bltu a0, a1, bad
  bgeu a1, a0, bad
  beq a0, a0, 1f
  j bad
1:
  bne a0, a1, 1f
  j bad
1:
  blt a0, a1, 1f
  j bad
1:
  bge a1, a0, 1f
  j bad
1:
  bge a1, a1, 1f
  j bad
1:
  bltu a1, a0, 1f
  j bad
1:
  bgeu a0, a1, 1f
  j bad
1:
  bgeu a1, a1, 1f
  j bad
1:

  # backward loop, taken three times then falls through
  li a2, 4
  li a3, 0
2:
  addi a3, a3, 3
  addi a2, a2, -1
  bnez a2, 2b
  CHECK_EQ a3, 12, 10

  # backward branch not taken on its first visit
  li a2, 0
3:
  addi a2, a2, 1
  li a4, 1
  blt a2, a4, 3b
  CHECK_EQ a2, 1, 11

  # jal link and jalr link, target with an offset and bit 0 set
  jal ra, sub_one
after_call:
  la a5, after_call
  CHECK_REG s1, a5, 12
  la t0, sub_two
  jalr ra, 1(t0)
  CHECK_EQ s2, 0x22, 13
  la t0, sub_two_plus
  addi t0, t0, -4
  jalr s3, 4(t0)
  CHECK_EQ s2, 0x33, 14

  # jalr reading and writing the same register
  la t1, sub_three
  jalr t1, 0(t1)
after_three:
  la a5, after_three
  CHECK_REG t1, a5, 15

  # jal with x0 and a far target
  j far_away
back_from_far:
  CHECK_EQ s0, 0x55, 16
  TEST_PASS

bad:
  TEST_FAIL 99

sub_one:
  mv s1, ra
  ret
  .align 2
sub_two:
  li s2, 0x22
  ret
sub_two_plus:
  li s2, 0x33
  jr s3
sub_three:
  jr t1

  .space 1500
far_away:
  li s0, 0x55
  j back_from_far
