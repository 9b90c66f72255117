// Bit 3 of the current level flipped in the checker hart while a wfi waits
// in thread mode. Source 1 at priority 5 then wakes the main hart alone, and
// sleep_o of the status group is the first output to differ.
// tb-args: +irq=300:1:1 +lockstep_fault=irq_level:1:3:200 +lockstep_expect=40
#include "../irq/irq.h"

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE
  wfi
  lw t3, 0(s2)
  CHECK_EQ t3, 1, 2
  TEST_PASS

  .balign 8
handler_1:
  lw t5, 0(s2)
  addi t5, t5, 1
  sw t5, 0(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1, irq_unexpected

  IRQ_LOG 2
