// A write-port difference of the checker hart in the last cycle it is
// compared before its block. With core_rst_ni dropped after cycle 300 the
// main hart's block rises in 299 and its reset in 300. The checker hart's
// block is that block two flops later, so it rises in 301, one cycle before
// the checker hart's reset in 302. Bit 681 of the WB register shows at the
// register-file write port in the cycle of its flip (the same bit as in
// lockstep_pipeline_wb), here in 300. That is the checker's output for main
// cycle t = 298, which is not blocked, so the error rises with group 7 in
// t + 4 = 302.
// tb-args: +core_reset_at=300 +lockstep_fault=wb:1:681:300 +lockstep_expect=80
#include "lockstep.h"

  TEST_BEGIN
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  LS_STREAM 128
  TEST_PASS
