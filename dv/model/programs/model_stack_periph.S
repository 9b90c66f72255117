// Stacked takes that meet peripheral loads waiting in WB: the take comes in
// the response cycle, after the access commits. The arrival is swept from
// outside over the wait.
// tb-args: +periph_latency=5 +periph_mem=40000000:40000fff +irq=300:1:1,310:1:0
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
  mv s5, sp
  li s3, 0
  li s4, 0x40000000
  FRAME_PATTERN
  csrsi mstatus, AMS_MSTATUS_MIE
poll:
  lw s6, 0(s4)
  lw s7, 4(s4)
  beqz s3, poll
  FRAME_PATTERN_CHECK 10
  CHECK_REG sp, s5, 30
  TEST_PASS

  .balign 8
handler:
  lw s8, 8(s4)
  FRAME_CLOBBER
  li s3, 1
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  IRQ_LOG 4
