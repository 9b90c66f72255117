// Slave writes into ITCM beside fence.i, beside pending BTIC fills, during
// divides and as a burst across commits. Each stretch of code runs long
// enough for the writes scheduled in it to land at several distances from
// its instructions, and the burst's words are loaded back while they change.
#include "ams_test.h"

.option norvc
.option norelax

#define CSR_MTCMARB 0x7C8
#define BURST_WORDS 4

.macro DMA_ITCM_WORK_BODY slot_mode
  TEST_BEGIN
  li t0, \slot_mode
  csrw CSR_MTCMARB, t0

  // fence.i, each one a WB redirect
  li s1, 0
  li s2, 14
fence_phase:
  fence.i
  addi s1, s1, 1
  addi s2, s2, -1
  bnez s2, fence_phase
  CHECK_EQ s1, 14, 2

  // a chain of jumps to fresh targets, each one a BTIC miss and a fill
  fence.i
  li s1, 0
jump_phase:
  .rept 40
  j 5f
5:
  addi s1, s1, 1
  .endr
  CHECK_EQ s1, 40, 3

  // dependent divides
  li a1, 0x7fffffff
  li a2, 1
divide_phase:
  .rept 8
  div a1, a1, a2
  .endr
  li t0, 0x7fffffff
  CHECK_REG a1, t0, 4

  // the burst's words loaded on every pass while the beats land
  la s3, burst_target
  li s4, 0
  li s5, 30
burst_phase:
  lw t1, 0(s3)
  lw t2, 12(s3)
  add s4, s4, t1
  add s4, s4, t2
  addi s5, s5, -1
  bnez s5, burst_phase
  beqz s4, 6f
  lw t1, 0(s3)
  CHECK_EQ t1, 0x11110001, 5
  lw t1, 28(s3)
  CHECK_EQ t1, 0x44440002, 6
  csrw CSR_MTCMARB, zero
  TEST_PASS
6:
  TEST_FAIL 7

  // Words the slave port writes, and what it writes there
  .balign 8
single_target:
  .word 0, 0
single_source:
  .word 0x5a5a0001, 0xa5a50002
burst_target:
  .rept BURST_WORDS
  .word 0, 0
  .endr
burst_source:
  .word 0x11110001, 0x11110002
  .word 0x22220001, 0x22220002
  .word 0x33330001, 0x33330002
  .word 0x44440001, 0x44440002
.endm
