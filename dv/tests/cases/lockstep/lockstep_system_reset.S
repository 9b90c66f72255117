// rst_ni clears an error that a flip of s5 in the checker hart set, and the
// rerun from the initializer on keeps it low
// tb-args: +lockstep_fault=regfile:1:644:150 +sys_reset_at=400 +lockstep_expect=80
#include "lockstep.h"

  TEST_BEGIN
  li s5, 0x1234
  LS_WAIT 100
  addi s5, s5, 1
  LS_WAIT 150
  TEST_PASS
