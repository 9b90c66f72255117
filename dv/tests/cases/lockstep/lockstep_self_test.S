// Self-test as the safety controller runs it: the request held for 352
// cycles, then two cycles later the error and every group high with no
// failure, and a clear. On the build without the checker hart the failure
// follows the request one cycle late.
// tb-args: +lockstep_test=200:352 +lockstep_clear=553
#include "lockstep.h"

  TEST_BEGIN
  LS_WORK 8, 2
  TEST_PASS

  LS_BUFFER
