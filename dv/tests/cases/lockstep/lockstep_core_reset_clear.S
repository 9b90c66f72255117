// The safety controller's recovery: a flip of s5 in the checker hart sets
// the error, a core reset brings the harts back in step with the error
// still set, a clear empties it, and the same flip in the rerun is caught
// again at t + 4
// tb-args: +lockstep_fault=regfile:1:644:150,regfile:1:644:1.150 +core_reset_at=400 +lockstep_clear=1.50 +lockstep_expect=80,80
#include "lockstep.h"

  TEST_BEGIN
  li s5, 0x1234
  LS_WAIT 100
  addi s5, s5, 1
  LS_WAIT 150
  TEST_PASS
