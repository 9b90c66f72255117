// A double-bit ITCM error in packets that are fetched but never executed
// tb-args: +double=@bad_after_jump,@bad_after_branch
#include "timing.h"

  TEST_BEGIN
  T_SETUP

  // The first read of a stream takes the target packet and the next one,
  // so the packet behind this jump is read
  j 1f
  .balign 8
1:
  j 2f
  .balign 8
bad_after_jump:
  .word 0x00000013, 0x00000013
2:

  // A backward branch taken as predicted, with the bad packet behind it
  j 4f
  .balign 8
3:
  T_CHECK 7, 2
  j 5f
  .balign 8
4:
  T_START
  j 6f
  .balign 8
6:
  beq zero, zero, 3b
  c.nop
  .balign 8
bad_after_branch:
  .word 0x00000013, 0x00000013
5:

  TEST_PASS

  T_BUFFERS
