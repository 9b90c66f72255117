// An interrupt taken while a divide runs abandons it, and the divide issues
// again after the mret
// tb-args: +irq=300:0:1,301:0:0,347:1:1
#include "irq.h"

#define SYNC_AT 300
#define IRQ_AT 347

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  SYNC_ENABLE
  csrsi mstatus, AMS_MSTATUS_MIE
  li a1, 1000
  li a2, 7

  // Divides issue in A + 8, 27, 46 and 65. The take in C + 4 = A + 51
  // falls five cycles into the third one.
  wfi
  div a0, a1, a2
  div a0, a1, a2
interrupted_divide:
  div a0, a1, a2
  div a0, a1, a2
  csrr s1, mcycle

  // Handler first instruction in C + 11 and its mret in C + 17, so the
  // third divide issues again in C + 24, the fourth in C + 43 and the csrr
  // in C + 62
  lw t3, 0(s2)
  CHECK_EQ t3, IRQ_AT + IRQ_HANDLER_READ, 2
  lw t3, 4(s2)
  la t4, interrupted_divide
  CHECK_REG t3, t4, 3
  CHECK_EQ s1, IRQ_AT + 65, 4
  CHECK_EQ a0, 142, 5
  TEST_PASS

  .balign 8
handler_1:
  csrr t3, mcycle
  csrr t4, mepc
  sw t3, 0(s2)
  sw t4, 4(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  IRQ_LOG 4
