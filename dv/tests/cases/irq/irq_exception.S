// An interrupt taken in the WB cycle of an instruction with an exception
// wins, the instruction does not commit and traps after the mret, while the
// older one of its pair commits. An mret that returns with interrupts
// disabled does not chain, even with a source waiting.
// tb-args: +irq=300:0:1,301:0:0,307:1:1,350:1:0,400:0:1,401:0:0,407:1:1,450:1:0,500:1:1
#include "irq.h"

// Source 1 edge at priority 5. Both handlers log mcause and mepc, and the
// thread logs a marker.
#define LOG_COUNT 0
#define LOG_ENTRIES 4
#define MARKER 0x55

.macro LOG_TRAP
  csrr s4, mcause
  csrr s5, mepc
  lw s6, LOG_COUNT(s2)
  slli s6, s6, 3
  add s6, s6, s2
  sw s4, LOG_ENTRIES(s6)
  sw s5, LOG_ENTRIES + 4(s6)
  lw s6, LOG_COUNT(s2)
  addi s6, s6, 1
  sw s6, LOG_COUNT(s2)
.endm

.macro CHECK_ENTRY n, cause, epc_label
  lw t3, LOG_ENTRIES + 8 * \n(s2)
  li t4, \cause
  CHECK_REG t3, t4, 10 + \n
  lw t3, LOG_ENTRIES + 8 * \n + 4(s2)
  la t4, \epc_label
  CHECK_REG t3, t4, 20 + \n
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  la t0, exception_handler
  csrw mtvec, t0
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  SYNC_ENABLE
  csrsi mstatus, AMS_MSTATUS_MIE
  li a3, 0

  // ecall issues in A + 8 and is in WB in A + 11, the take's cycle
  wfi
ecall_1:
  ecall

  // The addi commits with the take, the faulting load in its pair does not
  wfi
  addi a3, a3, 1
load_2:
  lw a4, 0(zero)
  CHECK_EQ a3, 1, 2

  // Inside a critical section, the exception handler's mret finds the
  // source waiting but must return, and the entry follows MIE
  csrci mstatus, AMS_MSTATUS_MIE
  li t4, 530
1:
  csrr t3, mcycle
  bltu t3, t4, 1b
ecall_3:
  ecall
  li t3, MARKER
  lw t4, LOG_COUNT(s2)
  slli t4, t4, 3
  add t4, t4, s2
  sw t3, LOG_ENTRIES(t4)
  la t3, marker
  sw t3, LOG_ENTRIES + 4(t4)
  lw t4, LOG_COUNT(s2)
  addi t4, t4, 1
  sw t4, LOG_COUNT(s2)
  csrsi mstatus, AMS_MSTATUS_MIE
marker:
  nop

  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 7, 3
  CHECK_ENTRY 0, MCAUSE_EXTERNAL, ecall_1
  CHECK_ENTRY 1, 11, ecall_1
  CHECK_ENTRY 2, MCAUSE_EXTERNAL, load_2
  CHECK_ENTRY 3, 5, load_2
  CHECK_ENTRY 4, 11, ecall_3
  CHECK_ENTRY 5, MARKER, marker
  CHECK_ENTRY 6, MCAUSE_EXTERNAL, marker
  TEST_PASS

  .balign 8
handler_1:
  LOG_TRAP
  mret

  .balign 8
exception_handler:
  LOG_TRAP
  csrr s4, mepc
  addi s4, s4, 4
  csrw mepc, s4
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  IRQ_LOG 20
