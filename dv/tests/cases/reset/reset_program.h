// Work loop for the reset programs. A program may be cut by a reset and
// rerun from the start on the same TCM contents, so it reads nothing that it
// has not written itself in the same run.
#ifndef RESET_PROGRAM_H
#define RESET_PROGRAM_H

#include "ams_test.h"

#define RESET_WORDS 64

// Fill a DTCM and an ITCM buffer with 3i + 1, sum both back, check the sums
// and a divide, \rounds times
.macro RESET_WORK rounds, code
  li s4, \rounds
1:
  la s2, reset_dtcm_buffer
  la s3, reset_itcm_buffer
  li t0, 0
  li t1, 1
2:
  sw t1, 0(s2)
  sw t1, 0(s3)
  addi t1, t1, 3
  addi s2, s2, 4
  addi s3, s3, 4
  addi t0, t0, 1
  li t2, RESET_WORDS
  bltu t0, t2, 2b

  la s2, reset_dtcm_buffer
  la s3, reset_itcm_buffer
  li t0, 0
  li a0, 0
  li a1, 0
3:
  lw t1, 0(s2)
  lw t2, 0(s3)
  add a0, a0, t1
  add a1, a1, t2
  addi s2, s2, 4
  addi s3, s3, 4
  addi t0, t0, 1
  li t3, RESET_WORDS
  bltu t0, t3, 3b
  CHECK_EQ a0, 6112, \code
  CHECK_EQ a1, 6112, \code + 1
  li t1, 7
  divu a2, a0, t1
  CHECK_EQ a2, 873, \code + 2
  addi s4, s4, -1
  bnez s4, 1b
.endm

.macro RESET_BUFFERS
  .section .text
  .balign 8
reset_itcm_buffer:
  .space RESET_WORDS * 4
  .section .bss
  .balign 8
reset_dtcm_buffer:
  .space RESET_WORDS * 4
.endm

#endif
