// Tail chains with a frame: A's stacked mret chains into B, which finds the
// same frame and FRAME set, and B's mret returns through it. B arrives
// during A's handler, so the chain happens in A's first mret cycle.
// tb-args: +irq=300:1:1,310:1:0,320:2:1,330:2:0
#include "stack.h"

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x230
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  mv s5, sp
  li s3, 0
  FRAME_PATTERN
  csrsi mstatus, AMS_MSTATUS_MIE
wait:
  beqz s3, wait
  FRAME_PATTERN_CHECK 10
  CHECK_REG sp, s5, 30
  csrr s9, MSTACK
  CHECK_IS s9, MSTACK_EN, 31
  csrr s9, MIRQLEVEL
  CHECK_IS s9, 0, 32
  la s10, handler_log
  lw s9, 0(s10)
  addi s8, s5, -FRAME_BYTES
  CHECK_REG s9, s8, 33
  lw s9, 4(s10)
  CHECK_IS s9, MSTACK_EN | MSTACK_FRAME, 34
  lw s9, 8(s10)
  CHECK_IS s9, 2, 35
  FRAME_LOG_CHECK frame_log, 40
  TEST_PASS

  .balign 8
handler_a:
  FRAME_CLOBBER
  .rept 20
  nop
  .endr
  mret

  .balign 8
handler_b:
  la t4, handler_log
  sw sp, 0(t4)
  csrr t3, MSTACK
  sw t3, 4(t4)
  csrr t3, MIRQID
  sw t3, 8(t4)
  FRAME_COPY frame_log
  FRAME_CLOBBER
  li s3, 1
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b

  .section .data
  .balign 8
frame_log:
  .space 80
handler_log:
  .space 16

  IRQ_LOG 4
