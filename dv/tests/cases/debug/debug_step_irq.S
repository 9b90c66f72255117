// An interrupt that becomes pending during single steps is taken neither in
// a step nor while halted, and once after the resume without step
// tb-args: +irq=200:1:1,201:1:0 +dbg=halt:150,w:dcsr:7,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,r:mcause,w:dcsr:3,resume
#include "../irq/irq.h"

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 0x2
  csrw MIRQTRIG0, t0
  li t0, 0x30
  csrw MIRQPRIO0, t0
  li t0, 0x2
  csrw MIRQEN0, t0
  li s3, 0
  li s4, 0
  csrsi mstatus, AMS_MSTATUS_MIE

1:
  addi s4, s4, 1
  beqz s3, 1b
  CHECK_EQ s3, 1, 2
  TEST_PASS

  .balign 4
handler:
  addi s3, s3, 1
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  IRQ_LOG 4
