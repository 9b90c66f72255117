// CSR writes that refetch, and the counter read and write rules
#include "timing.h"

  TEST_BEGIN
  T_SETUP

  // Refetching writes: the next instruction issues four cycles after WB
  // The CSR read result is ready three cycles after it issues
  csrr a0, mstatus
  addi a2, a3, 1
  T_START
  csrw mstatus, a0
  T_CHECK 8, 2

  T_START
  csrs mstatus, zero
  T_CHECK 2, 3

  // A register operand counts as a write even when its value is zero
  li a1, 0
  T_START
  csrc mstatus, a1
  T_CHECK 8, 4

  T_START
  csrsi mstatus, 0
  T_CHECK 2, 5

  T_START
  csrwi mie, 0
  T_CHECK 8, 6

  T_START
  csrw mstatush, zero
  T_CHECK 8, 7

  csrr a0, pmpcfg0
  addi a2, a3, 1
  T_START
  csrw pmpcfg0, a0
  T_CHECK 8, 8

  csrr a0, pmpaddr3
  addi a2, a3, 1
  T_START
  csrw pmpaddr3, a0
  T_CHECK 8, 9

  // The arbiter mode register lies in the custom range
  T_START
  csrwi 0x7c8, 0
  T_CHECK 8, 10

  // Writes elsewhere do not refetch
  T_START
  csrw mscratch, a0
  T_CHECK 2, 11

  T_START
  csrw mtvec, zero
  T_CHECK 2, 12
  la t0, ams_default_trap
  csrw mtvec, t0

  // mcycle holds the written value in the cycle after the write
  li a0, 1000
  csrw mcycle, a0
  csrr a1, mcycle
  csrr a2, mcycle
  CHECK_EQ a1, 1000, 13
  CHECK_EQ a2, 1001, 14

  // minstret does not count the instruction that writes it
  csrw minstret, zero
  csrr a1, minstret
  addi a3, a4, 1
  addi a5, a6, 1
  csrr a2, minstret
  CHECK_EQ a1, 0, 15
  CHECK_EQ a2, 3, 16

  // mcountinhibit stops mcycle
  csrwi mcountinhibit, 1
  addi a3, a4, 1
  csrr a1, mcycle
  addi a3, a4, 1
  csrr a2, mcycle
  csrwi mcountinhibit, 0
  CHECK_REG a1, a2, 17

  TEST_PASS

  T_BUFFERS
