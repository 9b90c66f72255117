// Sixteen core resets against the store and load loop, one in each rerun and
// one cycle later each time, with the block's port and lockstep checks on
// tb-args: +core_reset_at=700 +core_reset_more=701,702,703,704,705,706,707,708,709,710,711,712,713,714,715
#include "reset_program.h"

  TEST_BEGIN
  RESET_WORK 4, 2
  TEST_PASS

  RESET_BUFFERS
