// Slave writes into ITCM around an mret that can chain
#include "../irq/irq.h"

#define CSR_MTCMARB 0x7C8

// Case k lasts 96 cycles and its write lands in the slot of cycle 463 + 96k
// (the counter reads 0 in cycle 0). The sweep puts source 1's mret from two
// cycles ahead of its place in WB during the slot to two behind it, and
// source 2's request from the cycle before the slot to two after it. In the
// drop cases source 3 is requested from the cycle after the slot until before
// the mret comes back, and in the take cases source 5 is requested from the
// cycle after the slot while source 4's handler runs with MIE set.
#define SWEEPS 20
#define DROPS 3
#define TAKES 3
#define LOG_MAX (2 * SWEEPS + 2 * DROPS + 2 * TAKES)

#define LOG_COUNT 0
#define LOG_ID 4
#define LOG_EPC (LOG_ID + 4 * LOG_MAX)

.macro DMA_ITCM_MRET_CHAIN_BODY slot_mode, end_cycle
  TEST_BEGIN
  IRQ_INIT vectors

  // Sources 1, 2, 4 and 5 edge, 3 level, at priorities 3, 2, 2, 3 and 9
  li t0, 0x36
  csrw MIRQTRIG0, t0
  li t0, 0x932230
  csrw MIRQPRIO0, t0
  li t0, 0x3e
  csrw MIRQEN0, t0
  li t0, \slot_mode
  csrw CSR_MTCMARB, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  // Idle until the last case is over
  li t5, \end_cycle
idle:
  csrr t0, mcycle
  bltu t0, t5, idle
  csrci mstatus, AMS_MSTATUS_MIE
  csrw CSR_MTCMARB, zero

  // Entries in the order of the table, and mepc where it is given
  lw t2, LOG_COUNT(s2)
  la t0, expected
  lw t1, 0(t0)
  CHECK_REG t1, t2, 2
  mv t1, s2
1:
  lw t3, 4(t0)
  lw t4, LOG_ID(t1)
  CHECK_REG t3, t4, 3
  lw t3, 8(t0)
  beqz t3, 2f
  lw t4, LOG_EPC(t1)
  CHECK_REG t3, t4, 4
2:
  addi t0, t0, 8
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 1b

  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0x00, 5
  csrr t3, MIRQPEND0
  CHECK_EQ t3, 0x00, 6
  TEST_PASS

  .balign 8
handler:
  LOG_ENTRY
  mret

  // Runs its mret with MIE set, so source 5 can be taken at it
  .balign 8
handler_open:
  csrsi mstatus, AMS_MSTATUS_MIE
  LOG_ENTRY
open_mret:
  mret

  // Taken at open_mret or just after it. Its mepc is that mret, which
  // would return to itself, so the thread is resumed at its loop instead
  // with the level that the interrupted handler came from.
  .balign 8
handler_preempt:
  LOG_ENTRY
  la s4, idle
  csrw mepc, s4
  csrwi MIRQLEVEL, 9
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler, handler, handler, handler_open, handler_preempt

  // Words the slave port writes, and what it writes there
  .balign 8
itcm_target:
  .word 0, 0
itcm_source:
  .word 0x5a5a0001, 0xa5a50002

  // Count, then each entry's source and mepc (0 when any)
  .section .rodata
  .balign 4
expected:
  .word 2 * SWEEPS + 4 + 2 * TAKES
  .rept SWEEPS
  .word 1, 0, 2, 0
  .endr
  .word 1, 0, 3, 0, 1, 0, 1, 0
  .word 4, 0, 5, 0, 4, 0, 5, open_mret, 4, 0, 5, open_mret

  IRQ_LOG 1 + 2 * LOG_MAX
.endm

.macro LOG_ENTRY
  lw s5, LOG_COUNT(s2)
  slli s6, s5, 2
  add s6, s6, s2
  csrr s4, MIRQID
  sw s4, LOG_ID(s6)
  csrr s4, mepc
  sw s4, LOG_EPC(s6)
  addi s5, s5, 1
  sw s5, LOG_COUNT(s2)
.endm
