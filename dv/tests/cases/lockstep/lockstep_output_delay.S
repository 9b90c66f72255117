// Bit 739 of the first main-side output delay flop, which carries
// regfile_we_o[0], flipped in cycle 150. The harts agree, but the compare
// sees the main hart's write enable of cycle 149 inverted, so the error
// rises in cycle 153 with the register-file group.
// tb-args: +lockstep_fault=lockstep_out:0:739:150 +lockstep_compare_fault=80:149 +lockstep_expect=80
#include "lockstep.h"

  TEST_BEGIN
  LS_WAIT 100
  TEST_PASS
