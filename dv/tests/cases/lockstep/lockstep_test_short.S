// A self-test of 100 cycles ends before its walk, so the failure rises two
// cycles after the request falls and a clear leaves it. The next request
// lowers it, and that test, held for the whole walk, passes.
// tb-args: +lockstep_test=200:100,400:352 +lockstep_clear=301,753
#include "lockstep.h"

  TEST_BEGIN
  LS_WORK 8, 2
  TEST_PASS

  LS_BUFFER
