// One bit of the if3 pipeline register flipped in the checker hart while
// straight-line ALU work fills every stage. The layout of the register is
// the design's own, so the bit was picked from a few tried for one that
// reaches an output, and the groups are those our compare finds.
// tb-args: +lockstep_fault=if3:1:69:120 +lockstep_expect=any
#include "lockstep.h"

  TEST_BEGIN
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  LS_STREAM 64
  TEST_PASS
