// rst_ni alone while a peripheral load waits for its response. The response
// is never taken and no register sees it. The load reaches WB in cycle 64
// (run cycle 67), so rst_ni asserts in cycle 69, and after the initializer
// the rerun's accesses run as on a fresh start.
// tb-args: +periph_mem=40000000:40000fff +periph_latency=30 +sys_reset_at=72
// tb-seeds: 1 2
#include "periph.h"

  TEST_BEGIN
  P_SETUP
  li a0, 0x1111
  lw a0, 0x200(s1)
  CHECK_EQ a0, 0, 2

  li a1, 0x0BADCAFE
  sw a1, 0x204(s1)
  lhu a2, 0x204(s1)
  CHECK_EQ a2, 0xCAFE, 3
  lw a3, 0x204(s1)
  CHECK_EQ a3, 0x0BADCAFE, 4
  TEST_PASS

  P_BUFFERS
