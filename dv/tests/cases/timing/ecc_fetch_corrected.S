// Single-bit ITCM errors in executed packets are corrected at no cost
// tb-args: +flip=@corrected_target:5,@corrected_next:70,@corrected_loop:33
#include "timing.h"

  TEST_BEGIN
  T_SETUP

  // A data bit in the target packet, a check bit in the packet after it
  T_START
  j corrected_target
1:
  T_CHECK 8, 3

  // A loop whose body packet carries an error. The jump into it fills the
  // BTIC with the loop head, so every backward branch hits.
  li a1, 0
  li a2, 3
  T_START
  j corrected_loop
2:
  T_CHECK 17, 4
  CHECK_EQ a1, 3, 5

  TEST_PASS

  .balign 8
corrected_target:
  addi a0, a0, 1
  addi a1, a1, 2
  j 1b
  .balign 8
corrected_next:
  .word 0x00000013, 0x00000013

  .balign 8
corrected_loop:
  addi a1, a1, 1
  addi a2, a2, -1
  bnez a2, corrected_loop
  j 2b

  T_BUFFERS
