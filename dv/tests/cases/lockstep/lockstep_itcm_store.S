// s5 flipped in the checker hart and then stored to ITCM: the first
// difference is the write data of the ITCM data request
// tb-args: +lockstep_fault=regfile:1:644:150 +lockstep_expect=02
#include "lockstep.h"

  TEST_BEGIN
  li s5, 0x1234
  la s3, ls_itcm_word
  LS_WAIT 100
  sw s5, 0(s3)
  lw t1, 0(s3)
  CHECK_EQ t1, 0x1234, 2
  TEST_PASS

  .section .text
  .balign 8
ls_itcm_word:
  .word 0, 0
