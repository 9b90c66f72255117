# mhartid reads the hart_id_i value sampled at hart start
# tb-args: +hart_id=0000005a
#include "ams_test.h"

TEST_BEGIN
  csrr a0, mhartid
  CHECK_EQ a0, 0x5a, 2
  csrr a1, mhartid
  CHECK_REG a0, a1, 3
  TEST_PASS
