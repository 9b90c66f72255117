# minstret, mcycle and event counter semantics: reads, writes and inhibit
#include "ams_test.h"

TEST_BEGIN
  li s4, 5

  # minstret counts the instructions retired before the reading one
  csrr a0, minstret
  addi a2, s4, 1
  addi a3, s4, 1
  addi a4, s4, 1
  addi a5, s4, 1
  csrr a1, minstret
  sub a1, a1, a0
  CHECK_EQ a1, 5, 2

  # trapping instructions do not retire; the handler's own ones do
  TRAP_RECORD_ON
  csrr a0, minstret
  .word 0x0000000B
  csrr a1, minstret
  sub a1, a1, a0
  la t4, ams_trap_log
  li t5, 0
  sw t5, AMS_LOG_COUNT(t4)
  # ams_trap_record retires 31 instructions on this path, plus the first csrr
  CHECK_EQ a1, 32, 3

  # a write sets the value and the writing instruction is not counted
  li t0, 1000
  csrw minstret, t0
  csrr a0, minstret
  CHECK_EQ a0, 1000, 4
  li t0, 7
  csrw minstreth, t0
  csrr a0, minstreth
  CHECK_EQ a0, 7, 5
  csrw minstreth, zero

  # mcycle holds the written value in the next cycle and counts on
  li t0, 5000
  csrw mcycle, t0
  csrr a0, mcycle
  CHECK_EQ a0, 5000, 6
  li t0, 3
  csrw mcycleh, t0
  csrr a0, mcycleh
  CHECK_EQ a0, 3, 7
  csrw mcycleh, zero

  # inhibit stops mcycle and minstret
  li t0, 5
  csrw mcountinhibit, t0
  csrr a0, mcycle
  csrr a2, minstret
  addi a4, s4, 1
  addi a5, s4, 1
  csrr a1, mcycle
  csrr a3, minstret
  csrw mcountinhibit, zero
  CHECK_REG a0, a1, 8
  CHECK_REG a2, a3, 9
  csrr a0, mcycle
  csrr a1, mcycle
  sub a1, a1, a0
  CHECK_EQ a1, 1, 10

  # BTIC misses (mhpmcounter3) and EX redirects (mhpmcounter4): a jal, a
  # jalr, a taken forward branch and a loop of three backward branches whose
  # first one misses, second one hits and last one falls through
  csrw mhpmcounter3, zero
  csrw mhpmcounter4, zero
  j 1f
1:
  la t0, 2f
  jr t0
2:
  beq s4, s4, 3f
3:
  bne s4, s4, 3b
  li a0, 3
4:
  addi a0, a0, -1
  bnez a0, 4b
  csrr a1, mhpmcounter3
  csrr a2, mhpmcounter4
  CHECK_EQ a1, 2, 11
  CHECK_EQ a2, 3, 12

  # event counters are written like the others and stop when inhibited
  li t0, 50
  csrw mhpmcounter3, t0
  li t0, 0x18
  csrw mcountinhibit, t0
  j 5f
5:
  csrr a1, mhpmcounter3
  CHECK_EQ a1, 50, 13
  csrw mcountinhibit, zero
  csrr a1, mhpmcounter3h
  CHECK_EQ a1, 0, 14
  csrr a1, mhpmcounter5
  csrr a1, mhpmcounter6
  TEST_PASS
