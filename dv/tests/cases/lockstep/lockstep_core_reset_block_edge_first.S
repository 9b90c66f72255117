// The flip of lockstep_core_reset_block_edge_before one cycle later, in 301.
// That is the first cycle of the checker hart's block, paired with main
// cycle 299, in which the main hart's outputs are blocked too, so the
// error must stay low.
//
// Our compare reads the harts' own ports and does not model the block, so
// it would see this difference and expect the error in 303. Group 7 is
// therefore left out of our compare, and every group must then stay low in
// every cycle.
// tb-args: +core_reset_at=300 +lockstep_fault=wb:1:681:301 +lockstep_expect=none +lockstep_ignore=80
#include "lockstep.h"

  TEST_BEGIN
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  LS_STREAM 128
  TEST_PASS
