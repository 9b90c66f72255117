// Bit 8 of mepc flipped in the checker hart, then read by csrr
// tb-args: +lockstep_fault=mepc:1:8:150 +lockstep_expect=80
#include "lockstep.h"

  TEST_BEGIN
  li a1, 0x80000400
  csrw mepc, a1
  LS_WAIT 100
  csrr a0, mepc
  CHECK_REG a0, a1, 2
  TEST_PASS
