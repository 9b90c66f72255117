// rst_ni alone while a peripheral store waits for its response. The master
// port is reset with the rest and never takes the response, the bus keeps
// the word, and after the initializer the rerun finds it and goes on with
// new accesses. The store reaches WB in cycle 102 (run cycle 105), so rst_ni
// asserts in cycle 106 with 26 cycles of the wait left.
// tb-args: +periph_mem=40000000:40000fff +periph_latency=30 +sys_reset_at=109
// tb-seeds: 1 2
#include "periph.h"

#define MAGIC 0x5EED4321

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

  // Back to back after the restart
  li a1, 0x0BADCAFE
  sw a1, 0x104(s1)
  lh a2, 0x106(s1)
  CHECK_EQ a2, 0x0BAD, 4
  lbu a3, 0x104(s1)
  CHECK_EQ a3, 0xFE, 5
  TEST_PASS

  P_BUFFERS
