// Bit 230 of the first input delay flop, which carries bit 0 of the DTCM
// read data, flipped in the cycle that it holds the data of the lw. The
// checker hart corrects the single error, so the loaded value agrees and
// the first difference is the valid bit of its DTCM ECC report.
// tb-args: +lockstep_fault=lockstep_in:1:230:300 +lockstep_expect=08
#include "lockstep.h"

  TEST_BEGIN
  la s3, ls_buffer
  li t1, 0x1234
  sw t1, 0(s3)
  LS_WAIT 100
  lw t2, 0(s3)
  LS_WAIT 10
  CHECK_EQ t2, 0x1234, 2
  TEST_PASS

  LS_BUFFER
