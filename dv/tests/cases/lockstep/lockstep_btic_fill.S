// A bit of a pending BTIC fill flipped in the checker hart between the
// first miss of a loop head and the install of its entry, so that the loop
// then runs on a bad entry in the checker hart alone. The layout of the
// fill is the design's own, so the bit was picked from a few tried for one
// that reaches an output, and the groups are those our compare finds.
// tb-args: +lockstep_fault=btic_fill:1:216:71 +lockstep_expect=any
#include "lockstep.h"

  TEST_BEGIN
  fence.i
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  li t0, 100
  li a0, 0
  .balign 8
ls_loop_head:
  addi a0, a0, 3
  addi t0, t0, -1
  bnez t0, ls_loop_head
  CHECK_EQ a0, 300, 2
  TEST_PASS
