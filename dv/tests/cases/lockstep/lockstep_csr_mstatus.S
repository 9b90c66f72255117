// MIE of mstatus flipped in the checker hart with no interrupt enabled, so
// nothing acts on it until csrr reads mstatus into a register
// tb-args: +lockstep_fault=mstatus:1:3:150 +lockstep_expect=80
#include "lockstep.h"

  TEST_BEGIN
  LS_WAIT 100
  csrr a0, mstatus
  andi a0, a0, AMS_MSTATUS_MIE
  CHECK_EQ a0, 0, 2
  TEST_PASS
