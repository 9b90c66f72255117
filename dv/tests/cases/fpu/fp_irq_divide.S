// An interrupt taken while an fdiv.s runs abandons it like a divide, and it
// issues again from scratch after the mret
// tb-args: +irq=300:0:1,301:0:0,347:1:1
#include "../irq/irq.h"
.option arch, +zfinx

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
  li a1, 0x3F800000
  li a2, 0x40400000
  li a3, 0x41100000
  csrw fflags, zero

  // The same schedule as for integer divides: issue in A + 8, 27, 46 and
  // 65, and the take in C + 4 = A + 51 falls five cycles into the third
  wfi
  fsqrt.s a0, a3
  fdiv.s a0, a3, a2
interrupted_divide:
  fdiv.s a0, a1, a2
  fsqrt.s a4, a3
  csrr s1, mcycle

  // The first two are exact. The handler finds no flag, because the third
  // has not committed, and the third raises NX when it does. The mret
  // issues in C + 19 behind the store rule, so the third issues again in
  // C + 26, the fourth in C + 45 and the csrr in C + 64.
  lw t3, 0(s2)
  CHECK_EQ t3, IRQ_AT + IRQ_HANDLER_READ, 2
  lw t3, 4(s2)
  la t4, interrupted_divide
  CHECK_REG t3, t4, 3
  CHECK_EQ s1, IRQ_AT + 67, 4
  CHECK_EQ a0, 0x3EAAAAAB, 5
  CHECK_EQ a4, 0x40400000, 6
  lw t3, 8(s2)
  CHECK_EQ t3, 0, 7
  csrr t3, fflags
  CHECK_EQ t3, 0x01, 8
  TEST_PASS

  .balign 8
handler_1:
  csrr t3, mcycle
  csrr t4, mepc
  csrrw t5, fflags, zero
  sw t3, 0(s2)
  sw t4, 4(s2)
  sw t5, 8(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  IRQ_LOG 4
