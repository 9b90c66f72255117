// s5 flipped in the checker hart and then stored to the peripheral bus: the
// first difference is the write data of the peripheral request
// tb-args: +periph_mem=40000000:40000fff +lockstep_fault=regfile:1:644:150 +lockstep_expect=10
#include "lockstep.h"

  TEST_BEGIN
  li s5, 0x1234
  li s3, 0x40000100
  LS_WAIT 100
  sw s5, 0(s3)
  lw t1, 0(s3)
  CHECK_EQ t1, 0x1234, 2
  TEST_PASS
