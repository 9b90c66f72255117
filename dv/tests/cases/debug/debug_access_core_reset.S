// Register reads against the request block of two core resets while the
// hart is halted, both blocking from cycle 299. The read of the first run is
// done in cycle 298 and answered with the register. The read of the rerun
// would be done in cycle 299, so it is dropped, and held through the reset it
// is answered in cycle 1 with an error, because the restarted hart is not
// halted.
// tb-args: +core_reset_at=300 +core_reset_len=8 +core_reset_more=300 +dbg=halt:100,w:x10:13572468,at:296,r:x10,idle:20,halt:100,w:x10:2468ace0,at:297,r:x10
#include "../reset/reset_program.h"

  TEST_BEGIN
  RESET_WORK 4, 2
  TEST_PASS

  RESET_BUFFERS
