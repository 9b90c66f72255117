// wfi waits in WB for an enabled pending source of any priority and commits
// two cycles after it shows. With MIE set the interrupt is taken in that
// cycle, otherwise wfi redirects to the next instruction.
// tb-args: +irq=300:1:1,350:1:0,400:1:1,500:0:1,501:0:0,560:2:1
#include "irq.h"

// Source 1 edge at priority 5, source 0 level at 0, source 2 level at 1
// with the threshold at 1
#define C1 300
#define C2 400
#define C3 500

#define LOG_COUNT 0
#define LOG_CYCLE 4
#define LOG_EPC 12

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x150
  csrw MIRQPRIO0, t0
  li t0, 7
  csrw MIRQEN0, t0
  csrwi MIRQTHRESH, 1
  csrsi mstatus, AMS_MSTATUS_MIE

  // MIE set: wfi commits in C + 4 and the entry follows at once
  wfi
after_wfi_1:
  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 1, 2
  lw t3, LOG_CYCLE(s2)
  CHECK_EQ t3, C1 + IRQ_HANDLER_READ, 3
  lw t3, LOG_EPC(s2)
  la t4, after_wfi_1
  CHECK_REG t3, t4, 4

  // MIE clear: wfi commits in C + 4 and the next instruction issues four
  // cycles later, with the source left pending
  csrci mstatus, AMS_MSTATUS_MIE
  wfi
  csrr s1, mcycle
  CHECK_EQ s1, C2 + 11, 5
  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 1, 6
  csrr t3, MIRQPEND0
  CHECK_EQ t3, 2, 7
  csrsi mstatus, AMS_MSTATUS_MIE
after_enable:
  nop
  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 2, 8
  lw t3, LOG_EPC + 4(s2)
  la t4, after_enable
  CHECK_REG t3, t4, 9

  // A priority 0 source wakes wfi without an entry
  wfi
  csrr s1, mcycle
  CHECK_EQ s1, C3 + 11, 10
  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 2, 11

  // With source 2 pending below the threshold, wfi does not wait: it
  // commits in its own WB cycle and redirects
  li t4, 100
1:
  addi t4, t4, -1
  bnez t4, 1b
  csrr s0, mcycle
  wfi
  csrr s1, mcycle
  sub s1, s1, s0
  CHECK_EQ s1, 8, 12
  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 2, 13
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
  .word irq_unexpected, handler_1, irq_unexpected

  IRQ_LOG 8
