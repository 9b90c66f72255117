// The same flip of s5 in the main hart. The model cannot follow the main
// hart from there, so only the program's end is checked, and s5 is not.
// tb-args: +lockstep_fault=regfile:0:644:150 +lockstep_expect=80 +lockstep_model_stops
#include "lockstep.h"

  TEST_BEGIN
  li s5, 0x1234
  LS_WAIT 100
  addi s5, s5, 1
  LS_WAIT 10
  TEST_PASS
