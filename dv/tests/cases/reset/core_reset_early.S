// Hart reset while the first instructions are being fetched
// tb-args: +core_reset_at=5 +core_reset_len=1
#include "reset_program.h"

  TEST_BEGIN
  RESET_WORK 1, 2
  TEST_PASS

  RESET_BUFFERS
