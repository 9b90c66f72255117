// A stacked take from M-mode: frame contents, the handler's first commit in
// w+11, and every frame register, x2, fcsr and mstack back after the mret.
// tb-args: +irq=300:1:1,310:1:0
#include "stack.h"

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x30
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  li t0, 0x5A
  csrw FCSR, t0
  mv s5, sp
  li s3, 0
  FRAME_PATTERN
  csrsi mstatus, AMS_MSTATUS_MIE
wait:
  beqz s3, wait

  // Registers and CSRs after the return
  FRAME_PATTERN_CHECK 10
  CHECK_REG sp, s5, 30
  csrr s9, FCSR
  CHECK_IS s9, 0x5A, 31
  csrr s9, MSTACK
  CHECK_IS s9, MSTACK_EN, 32
  csrr s9, mstatus
  CHECK_IS s9, AMS_MSTATUS_MIE | AMS_MSTATUS_MPP, 33

  // The frame as the handler found it
  FRAME_LOG_CHECK frame_log, 40
  la s10, frame_log
  lw s9, 0(s10)
  la s8, wait
  CHECK_REG s9, s8, 50
  lw s9, 4(s10)
  CHECK_IS s9, ST_MPIE | ST_MPP_M | ST_PMPP_M, 51
  lw s9, 72(s10)
  CHECK_IS s9, 0x5A, 52
  la s10, handler_log
  lw s9, 0(s10)
  addi s8, s5, -FRAME_BYTES
  CHECK_REG s9, s8, 53
  lw s9, 4(s10)
  CHECK_IS s9, MSTACK_EN | MSTACK_FRAME, 54
  lw s9, 8(s10)
  CHECK_IS s9, 300 + IRQ_HANDLER_READ + 1, 55
  TEST_PASS

  .balign 8
handler:
  csrr t3, mcycle
  la t4, handler_log
  sw t3, 8(t4)
  sw sp, 0(t4)
  csrr t3, MSTACK
  sw t3, 4(t4)
  FRAME_COPY frame_log
  FRAME_CLOBBER
  csrwi FCSR, 0
  li s3, 1
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  .section .data
  .balign 8
frame_log:
  .space 80
handler_log:
  .space 16

  IRQ_LOG 4
