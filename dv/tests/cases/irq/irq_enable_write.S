// A pending request and the write that lets it in. After mstatus.MIE or
// mie.MEIE is set, the take follows in the next cycle. After a controller
// CSR write the tree is empty for two cycles, so the take comes three cycles
// after the write commits.
// tb-args: +irq=300:1:1,300:2:1,300:3:1,420:4:1
#include "irq.h"

// All edge sources: 1 at priority 3 under threshold 3, 2 disabled at 5, 3
// and 4 at 5
#define LOG_COUNT 0
#define LOG_CYCLE 4
#define LOG_ID 20

.macro WAIT_CYCLE cycle
  li t4, \cycle
1:
  csrr t3, mcycle
  bltu t3, t4, 1b
.endm

// The csrr issues in c and reads c + 3, the write issues in c + 1 and
// commits in w = c + 4. A take in w + 1 makes the handler's first mcycle
// read c + 15, a take in w + 3 makes it c + 17.
.macro CHECK_ENTRY n, id, distance
  lw t3, LOG_CYCLE + 4 * \n(s2)
  sub t3, t3, s0
  CHECK_EQ t3, \distance, 10 + \n
  lw t3, LOG_ID + 4 * \n(s2)
  CHECK_EQ t3, \id, 20 + \n
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 0x1e
  csrw MIRQTRIG0, t0
  li t0, 0x55530
  csrw MIRQPRIO0, t0
  li t0, 0x1a
  csrw MIRQEN0, t0
  csrwi MIRQTHRESH, 3

  // mstatus.MIE with source 3 offered
  WAIT_CYCLE 330
  csrr s0, mcycle
  csrsi mstatus, AMS_MSTATUS_MIE
  nop
  CHECK_ENTRY 0, 3, 12

  // mie.MEIE with source 4 offered
  csrw mie, zero
  WAIT_CYCLE 450
  li t0, MIE_MEIE
  csrr s0, mcycle
  csrs mie, t0
  nop
  CHECK_ENTRY 1, 4, 12

  // Threshold down to 2 lets source 1 in
  csrr s0, mcycle
  csrwi MIRQTHRESH, 2
  nop
  CHECK_ENTRY 2, 1, 14

  // Enabling source 2
  li t0, 0x1e
  csrr s0, mcycle
  csrw MIRQEN0, t0
  nop
  CHECK_ENTRY 3, 2, 14

  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 4, 2
  TEST_PASS

  .balign 8
handler:
  csrr s4, mcycle
  csrr s5, MIRQID
  lw s6, LOG_COUNT(s2)
  slli s7, s6, 2
  add s7, s7, s2
  sw s4, LOG_CYCLE(s7)
  sw s5, LOG_ID(s7)
  addi s6, s6, 1
  sw s6, LOG_COUNT(s2)
  mret

  .balign 4
vectors:
  .rept 8
  .word handler
  .endr

  IRQ_LOG 12
