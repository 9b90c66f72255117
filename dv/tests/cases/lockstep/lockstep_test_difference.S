// A flip of s5 in the checker hart reaches the register-file write port in
// the middle of a self-test. The test cannot tell it apart, every group is
// set, the walk still completes, and the clear after the test empties the
// flags for good because s5 is never read again.
// tb-args: +lockstep_fault=regfile:1:644:150 +lockstep_test=200:352 +lockstep_clear=553 +lockstep_expect=80
#include "lockstep.h"

  TEST_BEGIN
  li s5, 0x1234
  LS_WAIT 100
  addi s5, s5, 1
  LS_WAIT 300
  TEST_PASS
