// Stacked mrets from frames built by hand with privilege fields of 01 and
// 10, which the model takes as U: a return to M-mode with PMPP 10 leaves
// mstatus.MPP at U, and a return with MPP 01 goes to U-mode.
// tb-args: +irq=300:1:1,310:1:0,500:1:1,510:1:0
#include "stack.h"

  TEST_BEGIN
  IRQ_INIT vectors
  SET_TRAP user_ecall
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x30
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0
  csrwi MSTACK, MSTACK_EN
  li s3, 0
  csrsi mstatus, AMS_MSTATUS_MIE
wait:
  beqz s3, wait
  TEST_FAIL 2

  // Back in M-mode from the first frame, MIE set by its MPIE bit
back_m:
  csrr s9, mstatus
  li s8, AMS_MSTATUS_MPP | AMS_MSTATUS_MIE
  and s9, s9, s8
  CHECK_IS s9, AMS_MSTATUS_MIE, 10
wait_u:
  li s4, 2
  bne s3, s4, wait_u
  TEST_FAIL 3

user:
  ecall

  .balign 4
user_ecall:
  csrr s9, mcause
  CHECK_IS s9, 8, 20
  TEST_PASS

  .balign 8
handler:
  addi s3, s3, 1
  la sp, frame_m
  li t0, 1
  beq s3, t0, 1f
  la sp, frame_u
1:
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  .section .data
  .balign 16
frame_m:
  .word back_m, (3 << 11) | (1 << 7) | (2 << 28)
  .space 64
  .word 0, 0
frame_u:
  .word user, (1 << 11)
  .space 64
  .word 0, 0

  IRQ_LOG 4
