// Hart reset held for many cycles in the middle of the store loop
// tb-args: +core_reset_at=1203 +core_reset_len=50
#include "reset_program.h"

  TEST_BEGIN
  RESET_WORK 4, 2
  TEST_PASS

  RESET_BUFFERS
