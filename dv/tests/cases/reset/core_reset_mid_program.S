// Hart reset in the middle of the program: the rerun matches a fresh model
// tb-args: +core_reset_at=700
// tb-seeds: 1 2
#include "reset_program.h"

  TEST_BEGIN
  RESET_WORK 4, 2
  TEST_PASS

  RESET_BUFFERS
