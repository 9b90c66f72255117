// s5 flipped in the checker hart, then read through the debug port while
// the hart is halted: the first difference is the read data of the debug
// group
// tb-args: +lockstep_fault=regfile:1:644:150 +lockstep_expect=20 +dbg=halt:200,r:x21,resume
#include "lockstep.h"

  TEST_BEGIN
  li s5, 0x1234
  LS_WAIT 100
  li s5, 0
  TEST_PASS
