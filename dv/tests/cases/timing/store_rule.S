// No load or store issues in the cycle right after a store
#include "timing.h"

  TEST_BEGIN
  T_SETUP

  T_START
  sw a0, 0(s2)
  lw a1, 4(s2)
  T_CHECK 4, 2

  T_START
  sw a0, 0(s2)
  sw a1, 4(s2)
  T_CHECK 4, 3

  T_START
  sw a0, 0(s2)
  addi a2, a3, 1
  lw a1, 4(s2)
  T_CHECK 4, 4

  // The rule holds for slot B as well
  T_START
  sw a0, 0(s2)
  addi a2, a3, 1
  addi a4, a5, 1
  lw a1, 4(s2)
  T_CHECK 4, 5

  // A store in slot B
  T_START
  addi a2, a3, 1
  sw a0, 0(s2)
  lw a1, 4(s2)
  T_CHECK 4, 6

  // Any load or store, also one to the other TCM
  T_START
  sw a0, 0(s2)
  lw a1, 0(s3)
  T_CHECK 4, 7

  // Two cycles later a load issues freely
  T_START
  sw a0, 0(s2)
  addi a2, a3, 1
  addi a4, a5, 1
  addi a6, a7, 1
  lw a1, 4(s2)
  T_CHECK 4, 8

  // Byte and halfword stores in a row, then read back
  li a0, 0x11223344
  li a1, 0x55
  li a2, 0x6677
  T_START
  sw a0, 32(s2)
  sb a1, 33(s2)
  sh a2, 34(s2)
  T_CHECK 6, 9
  lw a3, 32(s2)
  CHECK_EQ a3, 0x66775544, 10

  TEST_PASS

  T_BUFFERS
