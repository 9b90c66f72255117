// A stacked take from U-mode: the frame goes below mscratch, which takes the
// user's x2, and the return to U exchanges them back.
// tb-args: +irq=400:1:1,410:1:0
#include "stack.h"

  TEST_BEGIN
  IRQ_INIT vectors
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
  SET_TRAP user_ecall
  csrwi MSTACK, MSTACK_EN
  la t0, kernel_top
  csrw mscratch, t0
  la t0, user
  csrw mepc, t0
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  li t0, AMS_MSTATUS_MPIE
  csrs mstatus, t0
  mv s5, sp
  li s3, 0
  mret

user:
  FRAME_PATTERN
wait:
  beqz s3, wait
  FRAME_PATTERN_CHECK 10
  CHECK_REG sp, s5, 30
  ecall

  // Back in M-mode through the ecall
user_ecall:
  csrr s9, mcause
  CHECK_IS s9, 8, 31
  csrr s9, mscratch
  la s8, kernel_top
  CHECK_REG s9, s8, 32
  csrr s9, MSTACK
  CHECK_IS s9, MSTACK_EN, 33
  FRAME_LOG_CHECK frame_log, 40
  la s10, frame_log
  lw s9, 0(s10)
  la s8, wait
  CHECK_REG s9, s8, 50
  lw s9, 4(s10)
  CHECK_IS s9, ST_MPIE | ST_PMPIE, 51
  la s10, handler_log
  lw s9, 0(s10)
  la s8, kernel_top - FRAME_BYTES
  CHECK_REG s9, s8, 52
  lw s9, 4(s10)
  CHECK_REG s9, s5, 53
  TEST_PASS

  .balign 8
handler:
  la t4, handler_log
  sw sp, 0(t4)
  csrr t3, mscratch
  sw t3, 4(t4)
  FRAME_COPY frame_log
  FRAME_CLOBBER
  li s3, 1
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  .section .data
  .balign 16
kernel_stack:
  .space 256
kernel_top:
frame_log:
  .space 80
handler_log:
  .space 16

  IRQ_LOG 4
