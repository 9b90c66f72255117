// hart_id_i is sampled at hart start, and again after a hart reset
// tb-args: +hart_id=5a +core_reset_at=400
#include "reset_program.h"

  TEST_BEGIN
  csrr a0, mhartid
  CHECK_EQ a0, 0x5a, 2
  RESET_WORK 1, 3
  csrr a0, mhartid
  CHECK_EQ a0, 0x5a, 6
  TEST_PASS

  RESET_BUFFERS
