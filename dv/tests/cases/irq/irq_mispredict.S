// An interrupt taken in the cycles around a mispredicted branch: the take
// wins over the EX redirect, and the branch runs again after the mret unless
// it had reached WB
// tb-args: +irq=300:0:1,301:0:0,304:1:1,305:1:0,400:0:1,401:0:0,405:1:1,406:1:0,500:0:1,501:0:0,506:1:1,507:1:0,600:0:1,601:0:0,607:1:1,608:1:0
#include "irq.h"

// Round r syncs in A_r and takes in A_r + 8 + r: the branch issues in
// A_r + 8, so the take finds it in ID, EX, MEM and WB
#define A0 300
#define A1 400
#define A2 500
#define A3 600

// Log: count, then mcycle and mepc of each entry
#define LOG_COUNT 0
#define LOG_CYCLE 4
#define LOG_EPC 20

.macro ROUND n
  wfi
branch_\n:
  beq zero, zero, target_\n
  TEST_FAIL 40 + \n
  .balign 8
target_\n:
.endm

.macro CHECK_ROUND n, at, epc_label
  lw t3, LOG_CYCLE + 4 * \n(s2)
  CHECK_EQ t3, \at + 4 + \n + IRQ_HANDLER_READ, 10 + \n
  lw t3, LOG_EPC + 4 * \n(s2)
  la t4, \epc_label
  CHECK_REG t3, t4, 20 + \n
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  SYNC_ENABLE
  csrsi mstatus, AMS_MSTATUS_MIE

  ROUND 0
  ROUND 1
  ROUND 2
  ROUND 3

  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 4, 2

  // Issuing, in EX (resolving) and in MEM (its redirect under way): the
  // branch is flushed. In WB it commits and mepc is the target.
  CHECK_ROUND 0, A0, branch_0
  CHECK_ROUND 1, A1, branch_1
  CHECK_ROUND 2, A2, branch_2
  CHECK_ROUND 3, A3, target_3
  TEST_PASS

  .balign 8
handler_1:
  csrr t3, mcycle
  csrr t4, mepc
  lw t5, LOG_COUNT(s2)
  slli t6, t5, 2
  add t6, t6, s2
  sw t3, LOG_CYCLE(t6)
  sw t4, LOG_EPC(t6)
  addi t5, t5, 1
  sw t5, LOG_COUNT(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  IRQ_LOG 12
