// A clear in the middle of a self-test is undone by the test compare of the
// same edge, so the error stays high, and the clear after the test empties it
// tb-args: +lockstep_test=200:400 +lockstep_clear=300,601
#include "lockstep.h"

  TEST_BEGIN
  LS_WORK 8, 2
  TEST_PASS

  LS_BUFFER
