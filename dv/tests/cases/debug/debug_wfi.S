// A halt while a wfi waits in WB, and the wfi after the resume, woken by a
// source that is enabled but below the threshold
// tb-args: +irq=400:1:1 +dbg=halt:200,r:dpc,r:dcsr,r:x9,resume
#include "../irq/irq.h"

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 0x2
  csrw MIRQEN0, t0
  li s1, 0
  wfi
  addi s1, s1, 1
  wfi
  addi s1, s1, 1
  CHECK_EQ s1, 2, 2
  TEST_PASS

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, irq_unexpected

  IRQ_LOG 4
