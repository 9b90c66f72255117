// System reset in the middle of the program: the initializer runs again, the
// program is loaded again and runs to the end
// tb-args: +sys_reset_at=900
// tb-seeds: 1 2
#include "reset_program.h"

  TEST_BEGIN
  RESET_WORK 4, 2
  TEST_PASS

  RESET_BUFFERS
