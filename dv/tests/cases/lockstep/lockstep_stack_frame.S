// Bit 0 of the stacking sequencer's doubleword index flipped in the checker
// hart in the middle of a stacked entry's frame. The checker runs two cycles
// behind, so in cycle 309 it writes DW2 of the frame of the take in 304, and
// with the index at 3 it sends another doubleword. The DTCM request is the
// first output to differ, and the error follows four cycles later. The main
// hart returns with every register intact.
// tb-args: +irq=300:1:1 +lockstep_fault=stack_index:1:0:309 +lockstep_expect=04
#include "../irq/irq.h"

#define MSTACK 0x7C9

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  csrwi MSTACK, 1

  // Values the frame must bring back
  li t0, 0x11111111
  li t1, 0x22222222
  li a0, 0x33333333
  li a5, 0x44444444
  li t4, 0x55555555
  csrsi mstatus, AMS_MSTATUS_MIE
  wfi

  CHECK_EQ t0, 0x11111111, 2
  CHECK_EQ t1, 0x22222222, 3
  CHECK_EQ a0, 0x33333333, 4
  CHECK_EQ a5, 0x44444444, 5
  CHECK_EQ t4, 0x55555555, 6
  lw t3, 0(s2)
  CHECK_EQ t3, 1, 7
  TEST_PASS

  // Clobbers what the frame holds
  .balign 8
handler_1:
  li t0, 0
  li t1, 0
  li a0, 0
  li a5, 0
  li t4, 0
  lw t6, 0(s2)
  addi t6, t6, 1
  sw t6, 0(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1, irq_unexpected

  IRQ_LOG 2
