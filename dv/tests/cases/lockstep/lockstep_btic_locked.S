// Entry 5 of the BTIC is locked for the head of a loop, filled by its first
// miss, and one of its bits flipped in the checker hart while the loop runs
// on hits. The entry's layout is the design's own, so the bit was picked
// from a few tried for one that reaches an output, and the groups are those
// our compare finds.
// tb-args: +lockstep_fault=btic_locked:1:1000:200 +lockstep_expect=any
#include "../btic/btic.h"

  TEST_BEGIN
  fence.i
  la s4, ls_loop_head
  BTIC_LOCK 5, s4
  li t0, 100
  li a0, 0
  .balign 8
ls_loop_head:
  addi a0, a0, 3
  addi t0, t0, -1
  bnez t0, ls_loop_head
  CHECK_EQ a0, 300, 2
  TEST_PASS
