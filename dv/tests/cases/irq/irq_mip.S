// mip.MEIP shows the controller's request, whatever mstatus.MIE and
// mie.MEIE say. It follows the threshold and the level with the latency of
// the request, and it is clear in a handler whose own source is the only one
// pending.
// tb-args: +irq=300:1:1,301:1:0,500:2:1
#include "irq.h"

#define MIP_MEIP 0x800

// Source 1 edge at priority 5, source 2 level at priority 5
#define LOG_COUNT 0
#define LOG_MIP 4

.macro WAIT_CYCLE cycle
  li t4, \cycle
1:
  csrr t3, mcycle
  bltu t3, t4, 1b
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  csrw mie, zero
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x550
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0

  // Nothing pending yet
  csrr t3, mip
  CHECK_EQ t3, 0, 2

  // Source 1 requests with both enables clear
  WAIT_CYCLE 320
  csrr t3, mip
  CHECK_EQ t3, MIP_MEIP, 3

  // The threshold at 5 takes the request away, and back at 4 it returns.
  // Each csrr issues four cycles after the refetching write commits, so the
  // tree has settled by its WB cycle.
  csrwi MIRQTHRESH, 5
  csrr t3, mip
  CHECK_EQ t3, 0, 4
  csrwi MIRQTHRESH, 4
  csrr t3, mip
  CHECK_EQ t3, MIP_MEIP, 5

  // So does the current level
  csrwi MIRQLEVEL, 5
  csrr t3, mip
  CHECK_EQ t3, 0, 6
  csrwi MIRQLEVEL, 0
  csrr t3, mip
  CHECK_EQ t3, MIP_MEIP, 7

  // Taken: the handler sees nothing pending, so MEIP is clear there
  li t0, MIE_MEIE
  csrw mie, t0
  csrsi mstatus, AMS_MSTATUS_MIE
  li t2, 1
2:
  lw t1, LOG_COUNT(s2)
  bne t1, t2, 2b
  lw t3, LOG_MIP(s2)
  CHECK_EQ t3, 0, 8
  csrr t3, mip
  CHECK_EQ t3, 0, 9

  // Source 2's line rises at 500 and stays high: with MIE clear, MEIP is
  // set from the request on and stays set
  csrci mstatus, AMS_MSTATUS_MIE
  WAIT_CYCLE 520
  csrr t3, mip
  CHECK_EQ t3, MIP_MEIP, 10
  csrr t3, MIRQPEND0
  CHECK_EQ t3, 4, 11
  csrw MIRQEN0, zero
  csrr t3, mip
  CHECK_EQ t3, 0, 12
  TEST_PASS

  .balign 8
handler_1:
  csrr s4, mip
  sw s4, LOG_MIP(s2)
  lw s5, LOG_COUNT(s2)
  addi s5, s5, 1
  sw s5, LOG_COUNT(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1, irq_unexpected

  IRQ_LOG 4
