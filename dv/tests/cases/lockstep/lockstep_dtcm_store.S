// s5 flipped in the checker hart and then stored to DTCM: the first
// difference is the write data of the DTCM data request
// tb-args: +lockstep_fault=regfile:1:644:150 +lockstep_expect=04
#include "lockstep.h"

  TEST_BEGIN
  li s5, 0x1234
  la s3, ls_buffer
  LS_WAIT 100
  sw s5, 0(s3)
  lw t1, 0(s3)
  CHECK_EQ t1, 0x1234, 2
  TEST_PASS

  LS_BUFFER
