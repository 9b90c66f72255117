// s7 flipped in both harts while it is unused, then written without a read:
// the flips never reach a compared output and no error may rise. Bit 713 is
// bit 9 of x23 (s7).
// tb-args: +lockstep_fault=regfile:0:713:120,regfile:1:713:140 +lockstep_expect=none
#include "lockstep.h"

  TEST_BEGIN
  li s7, 0x55
  LS_WAIT 100
  li s7, 5
  LS_WAIT 10
  CHECK_EQ s7, 5, 2
  TEST_PASS
