// Halts that meet stores to DTCM and ITCM at every stage: a store in MEM at
// the halt must not write, one in WB must
// tb-args: +dbg=halt:61,r:dpc,r:x18,r:x19,resume,halt:+8,r:dpc,r:x6,resume,halt:+9,r:dpc,r:x6,resume,halt:+10,r:dpc,r:x6,resume,halt:+11,r:dpc,r:x6,resume,halt:+12,r:dpc,r:x6,resume,halt:+13,r:dpc,r:x6,resume,halt:+14,r:dpc,r:x6,resume,halt:+15,r:dpc,r:x6,resume,halt:+16,r:dpc,r:x6,resume,halt:+17,r:dpc,r:x6,resume,halt:+7,r:dpc,r:x6,resume,halt:+6,r:dpc,r:x6,resume
#include "ams_test.h"

#define STORE_WORDS 24

TEST_BEGIN
  la s2, dtcm_words
  la s3, itcm_words
  li t0, 0
  li t1, 7
store_loop:
  sw t1, 0(s2)
  addi s2, s2, 4
  sw t1, 0(s3)
  addi s3, s3, 4
  addi t1, t1, 5
  addi t0, t0, 1
  li t2, STORE_WORDS
  bltu t0, t2, store_loop

  // sum both buffers back
  la s2, dtcm_words
  la s3, itcm_words
  li t0, 0
  li a0, 0
sum_loop:
  lw t1, 0(s2)
  lw t2, 0(s3)
  add a0, a0, t1
  add a0, a0, t2
  addi s2, s2, 4
  addi s3, s3, 4
  addi t0, t0, 1
  li t3, STORE_WORDS
  bltu t0, t3, sum_loop
  // 2 * (24 * 7 + 5 * 276)
  CHECK_EQ a0, 3096, 2
  TEST_PASS

  .balign 8
itcm_words:
  .rept STORE_WORDS
  .word 0
  .endr

  .data
  .balign 8
dtcm_words:
  .rept STORE_WORDS
  .word 0
  .endr
