// Divide and remainder: 18 cycles, nothing issues behind them meanwhile
#include "timing.h"

  TEST_BEGIN
  T_SETUP
  li a1, 1000
  li a2, 7

  T_START
  div a0, a1, a2
  T_CHECK 20, 2

  T_START
  div a0, a1, a2
  addi a3, a0, 1
  T_CHECK 21, 3

  T_START
  div a0, a1, a2
  addi a3, a4, 1
  T_CHECK 21, 4

  // A divide in slot B still ends the group
  T_START
  addi a4, a5, 1
  divu a0, a1, a2
  T_CHECK 20, 5

  // One multiply or divide a pair
  T_START
  mul a4, a5, a6
  div a0, a1, a2
  T_CHECK 21, 6

  // Dependent remainders
  T_START
  rem a0, a1, a2
  remu a3, a0, a2
  T_CHECK 39, 7
  CHECK_EQ a0, 6, 8
  CHECK_EQ a3, 6, 9

  // Divide by zero and overflow take the same time
  li a2, 0
  T_START
  div a0, a1, a2
  T_CHECK 20, 10
  CHECK_EQ a0, -1, 11
  li a1, 0x80000000
  li a2, -1
  T_START
  div a0, a1, a2
  T_CHECK 20, 12
  CHECK_EQ a0, 0x80000000, 13
  T_START
  rem a0, a1, a2
  T_CHECK 20, 14
  CHECK_EQ a0, 0, 15

  // A load right behind a divide
  T_START
  div a0, a1, a2
  lw a3, 0(s2)
  addi a4, a3, 1
  T_CHECK 23, 16

  TEST_PASS

  T_BUFFERS
