// Nesting: a handler that sets MIE again is preempted by a higher priority
// but not by its own, and it saves and restores mirqlevel around that as
// the controller page describes. The equal-priority source then tail-chains.
// tb-args: +irq=300:1:1,330:3:1,360:2:1
#include "irq.h"

// Source 1 (A) priority 5, source 2 (B) priority 9, source 3 (C) priority 5
#define LOG_COUNT 0
#define LOG_ID 4
#define LOG_LEVEL 24
#define FLAG_B 44

.macro LOG_ENTRY
  csrr t3, MIRQID
  csrr t4, MIRQLEVEL
  lw t5, LOG_COUNT(s2)
  slli t6, t5, 2
  add t6, t6, s2
  sw t3, LOG_ID(t6)
  sw t4, LOG_LEVEL(t6)
  addi t5, t5, 1
  sw t5, LOG_COUNT(s2)
.endm

.macro CHECK_ENTRY n, id, level
  lw t3, LOG_ID + 4 * \n(s2)
  CHECK_EQ t3, \id, 10 + \n
  lw t3, LOG_LEVEL + 4 * \n(s2)
  CHECK_EQ t3, \level, 20 + \n
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 0xe
  csrw MIRQTRIG0, t0
  li t0, 0x5950
  csrw MIRQPRIO0, t0
  li t0, 0xe
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  li t2, 5
1:
  lw t1, LOG_COUNT(s2)
  bne t1, t2, 1b

  // A at level 5, B over it at 9 with A's level saved, A again at 5 with
  // saved 5, A's restore, then C chained from A's mret. mirqid keeps B
  // once B has returned.
  CHECK_ENTRY 0, 1, 0x05
  CHECK_ENTRY 1, 2, 0x59
  CHECK_ENTRY 2, 2, 0x55
  CHECK_ENTRY 3, 2, 0x05
  CHECK_ENTRY 4, 3, 0x05
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0, 2
  TEST_PASS

  .balign 8
handler_a:
  addi sp, sp, -16
  sw t0, 0(sp)
  csrr t0, mepc
  sw t0, 4(sp)
  csrr t0, mstatus
  sw t0, 8(sp)
  csrr t0, MIRQLEVEL
  sw t0, 12(sp)
  LOG_ENTRY
  csrsi mstatus, AMS_MSTATUS_MIE

  // C (330) arrives at A's level and must wait, B (360) preempts
1:
  lw t0, FLAG_B(s2)
  beqz t0, 1b
  LOG_ENTRY

  csrci mstatus, AMS_MSTATUS_MIE
  lw t0, 12(sp)
  csrw MIRQLEVEL, t0
  LOG_ENTRY
  lw t0, 8(sp)
  csrw mstatus, t0
  lw t0, 4(sp)
  csrw mepc, t0
  lw t0, 0(sp)
  addi sp, sp, 16
  mret

  .balign 8
handler_b:
  LOG_ENTRY
  li t3, 1
  sw t3, FLAG_B(s2)
  mret

  .balign 8
handler_c:
  LOG_ENTRY
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b, handler_c

  IRQ_LOG 12
