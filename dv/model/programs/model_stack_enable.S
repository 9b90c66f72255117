// EN toggled by CSR writes while a source arrives: the take stacks when EN
// stands set after the commits of its cycle. The arrival is swept from
// outside so that the take meets each write's WB cycle.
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
  mv s5, sp
  li s3, 0
  FRAME_PATTERN
  csrsi mstatus, AMS_MSTATUS_MIE
toggle:
  csrwi MSTACK, MSTACK_EN
  csrwi MSTACK, 0
  beqz s3, toggle
  FRAME_PATTERN_CHECK 10
  CHECK_REG sp, s5, 30
  TEST_PASS

  // Record what the take did, then return either way
  .balign 8
handler:
  la s10, handler_log
  csrr s9, MSTACK
  sw s9, 0(s10)
  sw sp, 4(s10)
  li s3, 1
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  .section .data
  .balign 8
handler_log:
  .space 8

  IRQ_LOG 4
