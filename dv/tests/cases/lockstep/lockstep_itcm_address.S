// s3, the base of an ITCM store, flipped in the checker hart: the checker
// stores the same data one word pair away, so the first difference is the
// address of the ITCM data request
// tb-args: +lockstep_fault=regfile:1:579:150 +lockstep_expect=02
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
  .balign 16
ls_itcm_word:
  .word 0, 0, 0, 0
