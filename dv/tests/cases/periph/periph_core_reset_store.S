// A core reset while a peripheral store waits for its response: the bus
// completes the store and its response is dropped, and the rerun finds the
// word written. The store reaches WB in cycle 102 (and the run cycle of the
// testbench is the cycle plus 3), so the reset asserts in cycle 106.
// tb-args: +periph_mem=40000000:40000fff +periph_latency=30 +core_reset_at=109
// tb-seeds: 1 2
#include "periph.h"

#define MAGIC 0x5EED1234

  TEST_BEGIN
  P_SETUP

  // Zero on the first run, the store's data on the rerun
  lw a0, 0x100(s1)
  beqz a0, 1f
  CHECK_EQ a0, MAGIC, 2
1:
  li a1, MAGIC
  sw a1, 0x100(s1)
  lw a2, 0x100(s1)
  CHECK_EQ a2, MAGIC, 3

  // Accesses go on as usual after it
  li a1, 0x0BADCAFE
  sw a1, 0x104(s1)
  lh a2, 0x106(s1)
  CHECK_EQ a2, 0x0BAD, 4
  TEST_PASS

  P_BUFFERS
