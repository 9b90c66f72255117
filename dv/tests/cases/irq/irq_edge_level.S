// Level and edge sources: a level source stays pending while its line is
// high and ignores writes, an edge source holds its pending bit after the
// line drops until the entry or a write of 1 clears it
// tb-args: +irq=300:4:1,340:4:0,450:5:1,460:5:0,550:5:1,590:5:0,610:5:1,700:4:1,710:4:0
#include "irq.h"

// Source 4 level and source 5 edge, both at priority 5. The handlers use s4
// only, since they may land in the middle of a check.
#define LOG_COUNT4 0
#define LOG_COUNT5 4
#define LOG_PEND4 8
#define LOG_WRITTEN4 12
#define LOG_PEND5 16

.macro WAIT_CYCLE cycle
  li t4, \cycle
1:
  csrr t3, mcycle
  bltu t3, t4, 1b
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 0x20
  csrw MIRQTRIG0, t0
  li t0, 0x550000
  csrw MIRQPRIO0, t0
  li t0, 0x30
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  // Level: one entry, which waits for the line to drop
  WAIT_CYCLE 380
  lw t3, LOG_COUNT4(s2)
  CHECK_EQ t3, 1, 2
  lw t3, LOG_PEND4(s2)
  CHECK_EQ t3, 0x10, 3
  lw t3, LOG_WRITTEN4(s2)
  CHECK_EQ t3, 0x10, 4

  // Edge with MIE clear: pending after the line drops, cleared by a write
  csrci mstatus, AMS_MSTATUS_MIE
  WAIT_CYCLE 480
  csrr t3, MIRQPEND0
  CHECK_EQ t3, 0x20, 5
  li t3, 0x20
  csrw MIRQPEND0, t3
  csrr t3, MIRQPEND0
  CHECK_EQ t3, 0, 6
  csrsi mstatus, AMS_MSTATUS_MIE
  nop
  lw t3, LOG_COUNT5(s2)
  CHECK_EQ t3, 0, 7

  // Edge with MIE set: one entry a rising edge, the bit clear in the handler
  WAIT_CYCLE 640
  lw t3, LOG_COUNT5(s2)
  CHECK_EQ t3, 2, 8
  lw t3, LOG_PEND5(s2)
  CHECK_EQ t3, 0, 9

  // Level pulse with MIE clear: gone once the line drops
  csrci mstatus, AMS_MSTATUS_MIE
  WAIT_CYCLE 730
  csrr t3, MIRQPEND0
  CHECK_EQ t3, 0, 10
  csrsi mstatus, AMS_MSTATUS_MIE
  nop
  lw t3, LOG_COUNT4(s2)
  CHECK_EQ t3, 1, 11
  TEST_PASS

  .balign 8
handler_4:
  lw s4, LOG_COUNT4(s2)
  addi s4, s4, 1
  sw s4, LOG_COUNT4(s2)
  csrr s4, MIRQPEND0
  sw s4, LOG_PEND4(s2)
  li s4, 0x10
  csrw MIRQPEND0, s4
  csrr s4, MIRQPEND0
  sw s4, LOG_WRITTEN4(s2)
  // The device drops the line
1:
  csrr s4, MIRQPEND0
  andi s4, s4, 0x10
  bnez s4, 1b
  mret

  .balign 8
handler_5:
  lw s4, LOG_COUNT5(s2)
  addi s4, s4, 1
  sw s4, LOG_COUNT5(s2)
  csrr s4, MIRQPEND0
  sw s4, LOG_PEND5(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, irq_unexpected, irq_unexpected, irq_unexpected
  .word handler_4, handler_5

  IRQ_LOG 8
