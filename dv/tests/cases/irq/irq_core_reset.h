// Interrupt traffic cut by a core reset. Source 1 (edge, priority 5) enters
// A, which sets MIE again, source 2 (edge, 9) preempts it into B, which
// spins until cycle 480, source 3 (level, 3) is held high meanwhile and
// source 4 (edge, 2) leaves a pulse pending. After B and A, C and D chain
// from the mrets.
#include "irq.h"

#define SPIN_UNTIL 480
#define FLAG_B 4
#define LOG_COUNT 0
#define LOG_ID 8
#define LOG_LEVEL 32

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
  CHECK_EQ t3, \id, 20 + \n
  lw t3, LOG_LEVEL + 4 * \n(s2)
  CHECK_EQ t3, \level, 30 + \n
.endm

.macro IRQ_CORE_RESET_BODY
  TEST_BEGIN

  // Controller at its reset values, also after a reset in mid-traffic
  csrr a0, MIRQEN0
  CHECK_EQ a0, 0, 2
  csrr a0, MIRQTRIG0
  CHECK_EQ a0, 0, 3
  csrr a0, MIRQPEND0
  CHECK_EQ a0, 0, 4
  csrr a0, MIRQTHRESH
  CHECK_EQ a0, 0, 5
  csrr a0, MIRQLEVEL
  CHECK_EQ a0, 0, 6
  csrr a0, MIRQVEC
  CHECK_EQ a0, 0, 7
  csrr a0, MIRQID
  CHECK_EQ a0, 0, 8
  csrr a0, MIRQPRIO0
  CHECK_EQ a0, 0, 9
  csrr a0, mie
  CHECK_EQ a0, 0, 10
  csrr a0, mstatus
  andi a0, a0, AMS_MSTATUS_MIE | AMS_MSTATUS_MPIE
  CHECK_EQ a0, 0, 11

  // Source 4 in edge mode starts with nothing pending
  li t0, 0x16
  csrw MIRQTRIG0, t0
  csrr a0, MIRQPEND0
  CHECK_EQ a0, 0, 12

  IRQ_INIT vectors
  li t0, 0x23950
  csrw MIRQPRIO0, t0
  li t0, 0x1e
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  li t2, 5
1:
  lw t1, LOG_COUNT(s2)
  bne t1, t2, 1b

  // A at 5, B over it with A's level saved, A again after its restore,
  // then C and D chained in priority order
  CHECK_ENTRY 0, 1, 0x05
  CHECK_ENTRY 1, 2, 0x59
  CHECK_ENTRY 2, 2, 0x05
  CHECK_ENTRY 3, 3, 0x03
  CHECK_ENTRY 4, 4, 0x02
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0, 13
  csrr t3, MIRQEN0
  CHECK_EQ t3, 0x16, 14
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
1:
  lw t0, FLAG_B(s2)
  beqz t0, 1b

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
  li t3, SPIN_UNTIL
1:
  csrr t4, mcycle
  bltu t4, t3, 1b
  li t3, 1
  sw t3, FLAG_B(s2)
  mret

  // The level line stays high, so C takes its own enable away
  .balign 8
handler_c:
  LOG_ENTRY
  csrci MIRQEN0, 0x8
  mret

  .balign 8
handler_d:
  LOG_ENTRY
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b, handler_c, handler_d

  // In bss, so that the rerun starts from a clear log as the model does
  .section .bss
  .balign 8
  .globl irq_log
irq_log:
  .space 64
  .section .text
.endm
