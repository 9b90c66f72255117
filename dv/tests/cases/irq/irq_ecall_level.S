// An exception saves the controller's current level as the saved level, and
// its mret restores it. An ecall inside a priority-5 handler leaves 0x55 in
// mirqlevel after the ecall handler's mret, so a handler that raises
// exceptions keeps mirqlevel on its stack and writes it back before its own
// mret. Handler A does, handler B does not, and the thread then stays at B's
// level until it writes mirqlevel itself.
// tb-args: +irq=300:1:1,301:1:0,600:2:1,601:2:0,900:1:1,901:1:0
#include "irq.h"

// Source 1 (A) edge at priority 5, source 2 (B) edge at priority 7
#define LOG_COUNT 0
#define LOG_LEVEL 4

// mirqlevel into the next log word. Handlers use s4 to s7 only, which the
// thread leaves alone.
.macro LOG_LEVEL_NOW
  csrr s4, MIRQLEVEL
  lw s5, LOG_COUNT(s2)
  slli s6, s5, 2
  add s6, s6, s2
  sw s4, LOG_LEVEL(s6)
  addi s5, s5, 1
  sw s5, LOG_COUNT(s2)
.endm

.macro CHECK_LOG n, level
  lw t3, LOG_LEVEL + 4 * \n(s2)
  CHECK_EQ t3, \level, 20 + \n
.endm

.macro WAIT_LOG count
  li t2, \count
1:
  lw t1, LOG_COUNT(s2)
  bne t1, t2, 1b
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  la t0, exception_handler
  csrw mtvec, t0
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x750
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0

  // An ecall in thread code saves level 0 and changes nothing
  ecall
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0x00, 2
  csrsi mstatus, AMS_MSTATUS_MIE

  // A: 0x05 on entry, 0x55 in the ecall handler and after its mret, and
  // 0x00 in the thread after A's restore and mret
  WAIT_LOG 4
  CHECK_LOG 0, 0x00
  CHECK_LOG 1, 0x05
  CHECK_LOG 2, 0x55
  CHECK_LOG 3, 0x55
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0x00, 3

  // B: 0x07 on entry, 0x77 after the ecall, and B's mret then leaves the
  // thread at level 7, where A's next edge cannot enter
  WAIT_LOG 7
  CHECK_LOG 4, 0x07
  CHECK_LOG 5, 0x77
  CHECK_LOG 6, 0x77
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0x77, 4
  li t4, 1000
2:
  csrr t3, mcycle
  bltu t3, t4, 2b
  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 7, 5
  csrr t3, MIRQPEND0
  CHECK_EQ t3, 2, 6

  // Back to level 0: A enters at once and restores as before
  csrw MIRQLEVEL, zero
  WAIT_LOG 10
  CHECK_LOG 7, 0x05
  CHECK_LOG 8, 0x55
  CHECK_LOG 9, 0x55
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0x00, 7
  csrr t3, MIRQID
  CHECK_EQ t3, 1, 8
  TEST_PASS

// The ecall overwrites mepc and MPP, so both handlers keep them on the
// stack with mstatus. Only A keeps mirqlevel.
.macro SAVE_TRAP
  addi sp, sp, -16
  csrr s7, mepc
  sw s7, 0(sp)
  csrr s7, mstatus
  sw s7, 4(sp)
  csrr s7, MIRQLEVEL
  sw s7, 8(sp)
.endm

.macro RESTORE_TRAP
  lw s7, 4(sp)
  csrw mstatus, s7
  lw s7, 0(sp)
  csrw mepc, s7
  addi sp, sp, 16
.endm

  .balign 8
handler_a:
  SAVE_TRAP
  LOG_LEVEL_NOW
  ecall
  LOG_LEVEL_NOW
  lw s7, 8(sp)
  csrw MIRQLEVEL, s7
  RESTORE_TRAP
  mret

  .balign 8
handler_b:
  SAVE_TRAP
  LOG_LEVEL_NOW
  ecall
  LOG_LEVEL_NOW
  RESTORE_TRAP
  mret

// Logs the level and returns past the ecall. The thread's own ecall comes
// before the log is in use, so it logs the level at 0 into word 0.
  .balign 8
exception_handler:
  LOG_LEVEL_NOW
  csrr s4, mepc
  addi s4, s4, 4
  csrw mepc, s4
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b

  IRQ_LOG 16
