// A bit of s5 flipped in the checker hart's register file while the hart
// waits. The addi that writes s5 back shows it at the register-file write
// port, so the error rises with the register-file group alone. Bit 644 is
// bit 4 of x21 (s5).
// tb-args: +lockstep_fault=regfile:1:644:150 +lockstep_expect=80
#include "lockstep.h"

  TEST_BEGIN
  li s5, 0x1234
  LS_WAIT 100
  addi s5, s5, 1
  LS_WAIT 10
  CHECK_EQ s5, 0x1235, 2
  TEST_PASS
