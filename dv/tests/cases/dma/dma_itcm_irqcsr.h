// Slave writes into ITCM around a write to a controller CSR
#include "../irq/irq.h"

#define CSR_MTCMARB 0x7C8

// Case k lasts 128 cycles and its write lands in the slot of cycle 463 + 128k.
// Source 1 (cases 0 to 4) or source 3 (cases 5 to 9) opens a handler that
// sets MIE and writes mirqthresh or mirqen so that source 2 no longer
// qualifies. The sweep puts that write in WB from two cycles before the slot
// to two after it, and source 2 is requested from the cycle after the slot.
#define CASES 10
#define LOG_MAX (2 * CASES)

#define LOG_COUNT 0
#define LOG_ID 4
#define LOG_EPC (LOG_ID + 4 * LOG_MAX)

.macro DMA_ITCM_IRQCSR_BODY slot_mode, end_cycle
  TEST_BEGIN
  IRQ_INIT vectors

  // Sources 1 to 3 edge, at priorities 3, 9 and 3
  li t0, 0xe
  csrw MIRQTRIG0, t0
  li t0, 0x3930
  csrw MIRQPRIO0, t0
  li t0, 0xe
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
  csrr t3, MIRQTHRESH
  CHECK_EQ t3, 0, 7
  csrr t3, MIRQEN0
  CHECK_EQ t3, 0xe, 8
  TEST_PASS

  // Source 2 can preempt once MIE is set, and its entry and mret overwrite
  // mepc, MPP and the saved level, so we put those back before the mret
  .balign 8
handler_thresh:
  LOG_ENTRY
  csrr s7, mepc
  csrr s8, mstatus
  csrr s9, MIRQLEVEL
  li s3, 9
  csrsi mstatus, AMS_MSTATUS_MIE
  nop
  nop
  nop
  nop
thresh_write:
  csrw MIRQTHRESH, s3
  nop
  nop
  nop
  nop
  csrw mstatus, s8
  csrw mepc, s7
  csrw MIRQLEVEL, s9
  csrw MIRQTHRESH, zero
  mret

  .balign 8
handler_enable:
  LOG_ENTRY
  csrr s7, mepc
  csrr s8, mstatus
  csrr s9, MIRQLEVEL
  li s3, 4
  csrsi mstatus, AMS_MSTATUS_MIE
  nop
  nop
  nop
  nop
enable_write:
  csrc MIRQEN0, s3
  nop
  nop
  nop
  nop
  csrw mstatus, s8
  csrw mepc, s7
  csrw MIRQLEVEL, s9
  csrs MIRQEN0, s3
  mret

  .balign 8
handler_late:
  LOG_ENTRY
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_thresh, handler_late, handler_enable

  // Words the slave port writes, and what it writes there
  .balign 8
itcm_target:
  .word 0, 0
itcm_source:
  .word 0x5a5a0001, 0xa5a50002

  // Count, then each entry's source and mepc (0 when any). Source 2 finds
  // the write uncommitted when it sat in WB in the slot or came later, and
  // two cycles late the take commits the last nop pair and not the one in
  // MEM.
  .section .rodata
  .balign 4
expected:
  .word 2 * CASES
  .word 1, 0, 2, 0, 1, 0, 2, 0, 1, 0, 2, thresh_write
  .word 1, 0, 2, thresh_write, 1, 0, 2, thresh_write - 4
  .word 3, 0, 2, 0, 3, 0, 2, 0, 3, 0, 2, enable_write
  .word 3, 0, 2, enable_write, 3, 0, 2, enable_write - 4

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
