// A core reset while a peripheral load waits for its response: the bus
// completes the load and its response is dropped, so the rerun sees nothing
// of it. The load reaches WB in cycle 64 (and the run cycle of the testbench
// is the cycle plus 3), so the reset asserts in cycle 69, and the rerun's
// first access comes long after the response.
// tb-args: +periph_mem=40000000:40000fff +periph_latency=30 +core_reset_at=72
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
  TEST_PASS

  P_BUFFERS
