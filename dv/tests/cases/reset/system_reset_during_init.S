// System reset while the initializer runs: it starts over, and the hart's
// first fetch still falls right behind it
// tb-args: +preload +sys_reset_at=2000
#include "reset_program.h"

  TEST_BEGIN
  RESET_WORK 1, 2
  TEST_PASS

  RESET_BUFFERS
