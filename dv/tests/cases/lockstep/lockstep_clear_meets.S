// s6 and s5 flipped in the checker hart. The store of s6 sets the DTCM
// group, and a clear is placed at the edge at which the write of s5 sets
// the register-file group, so the error stays high with that group alone.
// Bit 676 is bit 4 of x22 (s6).
// tb-args: +lockstep_fault=regfile:1:676:120,regfile:1:644:150 +lockstep_clear=330 +lockstep_expect=04
#include "lockstep.h"

  TEST_BEGIN
  li s5, 0x1234
  li s6, 0x5678
  la s3, ls_buffer
  LS_WAIT 100
  sw s6, 0(s3)
  LS_WAIT 10
  addi s5, s5, 1
  LS_WAIT 10
  TEST_PASS

  LS_BUFFER
