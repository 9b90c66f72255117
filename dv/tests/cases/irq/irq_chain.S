// Tail chaining: an mret that finds a source above its return level goes
// straight to that handler, seven cycles after the mret commits, keeping the
// saved level. A source that arrives as the mret chains waits for the next
// mret, and one that arrives two cycles earlier wins the chain.
// tb-args: +irq=400:1:1,400:2:1,420:3:1,500:1:0,500:2:0,500:3:0,600:1:1,600:2:1,618:3:1
#include "irq.h"

// Sources 1 (A, priority 3), 2 (B, 2) and 3 (D, 7), the thread at level 1
#define A1 400
#define A2 600

// Each handler's mret commits 11 cycles after its first instruction issues,
// so a chained handler reads mcycle 18 cycles after the one before it
#define CHAIN_STEP 18

.macro CHECK_ENTRY n, cycle, id, level
  lw t3, 12 * \n(s2)
  CHECK_EQ t3, \cycle, 10 + \n
  lw t3, 12 * \n + 4(s2)
  CHECK_EQ t3, \id, 20 + \n
  lw t3, 12 * \n + 8(s2)
  CHECK_EQ t3, \level, 30 + \n
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 0xe
  csrw MIRQTRIG0, t0
  li t0, 0x7230
  csrw MIRQPRIO0, t0
  li t0, 0xe
  csrw MIRQEN0, t0
  csrwi MIRQLEVEL, 1
  mv a0, s2
  csrsi mstatus, AMS_MSTATUS_MIE

  // D's cycle 0 is A's mret cycle: A, B, D
  addi t2, s2, 36
1:
  bne a0, t2, 1b
  CHECK_ENTRY 0, A1 + IRQ_HANDLER_READ, 1, 0x13
  CHECK_ENTRY 1, A1 + IRQ_HANDLER_READ + CHAIN_STEP, 2, 0x12
  CHECK_ENTRY 2, A1 + IRQ_HANDLER_READ + 2 * CHAIN_STEP, 3, 0x17
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0x11, 2

  // D's cycle 0 two cycles before A's mret: A, D, B
  addi t2, s2, 72
1:
  bne a0, t2, 1b
  CHECK_ENTRY 3, A2 + IRQ_HANDLER_READ, 1, 0x13
  CHECK_ENTRY 4, A2 + IRQ_HANDLER_READ + CHAIN_STEP, 3, 0x17
  CHECK_ENTRY 5, A2 + IRQ_HANDLER_READ + 2 * CHAIN_STEP, 2, 0x12
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0x11, 3
  TEST_PASS

  .balign 8
handler:
  csrr t3, mcycle
  csrr t4, MIRQID
  csrr t5, MIRQLEVEL
  sw t3, 0(a0)
  sw t4, 4(a0)
  sw t5, 8(a0)
  addi a0, a0, 12
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler, handler, handler

  IRQ_LOG 20
