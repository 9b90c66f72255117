// Halts that are held back: during an interrupt entry until the handler has
// issued, and by the handler's mret in WB; a halt that meets an interrupt
// take wins, and the interrupt is taken after the resume
// tb-args: +irq=300:1:1,301:1:0,400:1:1,401:1:0 +dbg=halt:305,r:dpc,r:mepc,r:mcause,r:mstatus,resume,halt:+10,r:dpc,r:dcsr,r:mstatus,resume,halt:403,r:dpc,r:mcause,r:mepc,r:mstatus,resume
#include "../irq/irq.h"

  TEST_BEGIN
  TRAP_RECORD_ON
  IRQ_INIT vectors
  li t0, 0x2
  csrw MIRQTRIG0, t0
  li t0, 0x30
  csrw MIRQPRIO0, t0
  li t0, 0x2
  csrw MIRQEN0, t0
  li s3, 0
  csrsi mstatus, AMS_MSTATUS_MIE

  // first edge: the halt falls into the entry
1:
  beqz s3, 1b

  // second edge: the halt meets the take
  li t0, 2
1:
  bne s3, t0, 1b
  CHECK_EQ s4, 2, 3
  TEST_PASS

  .balign 4
handler:
  addi s3, s3, 1
  csrr s5, mepc
  addi s4, s4, 1
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  IRQ_LOG 4
