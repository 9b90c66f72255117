// Lines 5 and 6 held high through the core reset reach the controller in
// cycle 1 of the hart. Both are level sources then, so both read pending but
// request nothing until enabled. Source 5 is taken as soon as it is enabled.
// Source 6, switched to edge mode first, has seen no rise and is taken only
// after its line falls and rises again. The rerun after the core reset finds
// both lines high again.
// tb-args: +irq_hold=5,6 +irq=400:6:0,420:6:1 +core_reset_at=200
// tb-seeds: 1 2
#include "../irq/irq.h"

#define LOG_COUNT 0
#define LOG_ID 4

.macro LOG_ENTRY
  csrr t3, MIRQID
  lw t4, LOG_COUNT(s2)
  slli t5, t4, 2
  add t5, t5, s2
  sw t3, LOG_ID(t5)
  addi t4, t4, 1
  sw t4, LOG_COUNT(s2)
.endm

  TEST_BEGIN

  csrr a0, MIRQEN0
  CHECK_EQ a0, 0, 2
  csrr a0, MIRQTRIG0
  CHECK_EQ a0, 0, 3
  csrr a0, MIRQPEND0
  CHECK_EQ a0, 0x60, 4
  csrr a0, mip
  CHECK_EQ a0, 0, 5

  li t0, 0x40
  csrw MIRQTRIG0, t0
  csrr a0, MIRQPEND0
  CHECK_EQ a0, 0x20, 6

  IRQ_INIT vectors
  li t0, 0x04300000
  csrw MIRQPRIO0, t0
  li t0, 0x60
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  li t2, 2
1:
  lw t1, LOG_COUNT(s2)
  bne t1, t2, 1b

  lw t3, LOG_ID(s2)
  CHECK_EQ t3, 5, 7
  lw t3, LOG_ID + 4(s2)
  CHECK_EQ t3, 6, 8
  csrr t3, MIRQPEND0
  CHECK_EQ t3, 0x20, 9
  TEST_PASS

  // The line stays high, so source 5 takes its own enable away
  .balign 8
handler_5:
  LOG_ENTRY
  li t3, 0x20
  csrc MIRQEN0, t3
  mret

  .balign 8
handler_6:
  LOG_ENTRY
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, irq_unexpected, irq_unexpected, irq_unexpected, irq_unexpected
  .word handler_5, handler_6

  .section .bss
  .balign 8
  .globl irq_log
irq_log:
  .space 16
  .section .text
