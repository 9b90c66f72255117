// An interrupt whose take falls while a peripheral access holds WB is taken
// in the cycle after the response, when the access and its partner commit,
// and its handler issues seven cycles later. Source 1 rises four times: the
// take would fall in the access's WB cycle, in the middle of the wait, in
// the last cycle before the response, and in the response cycle itself. A
// line change in cycle C is taken in C + 4, and the accesses reach WB in
// cycles 291, 362, 433 and 504.
// tb-args: +periph_mem=40000000:40000fff +periph_latency=20 +irq=287:1:1,290:1:0,368:1:1,371:1:0,448:1:1,451:1:0,520:1:1,523:1:0
#include "periph.h"

#define LATENCY 20
#define MIRQEN0 0xBC0
#define MIRQTRIG0 0xBC4
#define MIRQVEC 0xBC8
#define MIRQPRIO0 0xBD0
#define MIE_MEIE 0x800

// The access issues in c0 + 1, its WB cycle is c0 + 4, the response comes
// in c0 + 4 + LATENCY and the access commits a cycle later. The handler's
// mcycle read issues seven cycles after the commit and reads three cycles
// later, 12 + LATENCY after the opening read.
#define HANDLER_READ (12 + LATENCY)

// Wait for the handler's count in s9, then check its log: the mcycle
// distance in s6, mepc in s7 and the loaded register as the handler saw it
// in s8
.macro AWAIT count, next, value, code
1:
  li t0, \count
  bne s9, t0, 1b
  CHECK_EQ s6, HANDLER_READ, \code
  la t0, \next
  CHECK_REG s7, t0, \code + 1
  CHECK_EQ s8, \value, \code + 2
.endm

  TEST_BEGIN
  P_SETUP
  li s9, 0
  li t0, 0x11111111
  sw t0, 0(s1)
  li t0, 0x22222222
  sw t0, 4(s1)
  li t0, 0x33333333
  sw t0, 8(s1)
  li t0, 0x44444444
  sw t0, 12(s1)

  // Source 1: rising edge, priority 5
  la t0, vectors
  csrw MIRQVEC, t0
  li t0, MIE_MEIE
  csrw mie, t0
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  // A fixed wait, so that the accesses fall in known cycles
  li t0, 40
2:
  addi t0, t0, -1
  bnez t0, 2b

  // Take due in the WB cycle
  P_START
  lw a0, 0(s1)
after_1:
  addi a2, a0, 1
  AWAIT 1, after_1, 0x11111111, 10

  // Due in the middle, with a younger partner that commits too
  P_START
  lw a0, 4(s1)
  addi a2, a3, 1
after_2:
  addi a2, a0, 1
  AWAIT 2, after_2, 0x22222222, 20

  // Due in the last cycle before the response, with an older partner
  P_START
  addi a2, a3, 1
  lw a0, 8(s1)
after_3:
  addi a2, a0, 1
  AWAIT 3, after_3, 0x33333333, 30

  // Due in the response cycle, the last frozen one
  P_START
  lw a0, 12(s1)
after_4:
  addi a2, a0, 1
  AWAIT 4, after_4, 0x44444444, 40
  TEST_PASS

  .balign 4
handler:
  csrr s6, mcycle
  sub s6, s6, s0
  csrr s7, mepc
  mv s8, a0
  addi s9, s9, 1
  mret

irq_unexpected:
  TEST_FAIL 0x200

  .balign 4
vectors:
  .word irq_unexpected, handler

  P_BUFFERS
