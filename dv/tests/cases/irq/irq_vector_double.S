// A double error in a vector table entry: the entry becomes an instruction
// access fault through mtvec with mtval the entry's address and mepc the
// interrupted instruction
// tb-args: +double=@bad_entries +irq=250:1:1,300:2:1
#include "irq.h"

// Sources 1 and 2, edge, priority 5. Source 2's entry is unreadable.
#define LOG_COUNT 0
#define LOG_FAULTS 4
#define LOG_CAUSE 8
#define LOG_TVAL 12
#define LOG_EPC 16
#define LOG_ID 20

  TEST_BEGIN
  IRQ_INIT vectors
  la t0, fault_handler
  csrw mtvec, t0
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x550
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE

wait_loop:
  lw t1, LOG_FAULTS(s2)
  beqz t1, wait_loop
wait_end:

  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 1, 2
  lw t3, LOG_CAUSE(s2)
  CHECK_EQ t3, 1, 3
  lw t3, LOG_TVAL(s2)
  la t4, bad_entries
  CHECK_REG t3, t4, 4
  lw t3, LOG_EPC(s2)
  la t4, wait_loop
  bltu t3, t4, 1f
  la t4, wait_end
  bltu t3, t4, 2f
1:
  TEST_FAIL 5
2:
  lw t3, LOG_ID(s2)
  CHECK_EQ t3, 2, 6
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0, 7
  csrr t3, mstatus
  andi t3, t3, AMS_MSTATUS_MIE
  CHECK_EQ t3, AMS_MSTATUS_MIE, 8
  TEST_PASS

  .balign 8
handler_1:
  lw t5, LOG_COUNT(s2)
  addi t5, t5, 1
  sw t5, LOG_COUNT(s2)
  mret

  .balign 8
fault_handler:
  csrr t5, mcause
  sw t5, LOG_CAUSE(s2)
  csrr t5, mtval
  sw t5, LOG_TVAL(s2)
  csrr t5, mepc
  sw t5, LOG_EPC(s2)
  csrr t5, MIRQID
  sw t5, LOG_ID(s2)
  li t5, 1
  sw t5, LOG_FAULTS(s2)
  mret

  IRQ_UNEXPECTED

  // Source 2's entry shares its TCM word with source 3's only
  .balign 8
vectors:
  .word irq_unexpected, handler_1
bad_entries:
  .word irq_unexpected, irq_unexpected
  .word irq_unexpected, irq_unexpected

  IRQ_LOG 8
