// Data accesses to ITCM: a load freezes c + 2, a store c + 2 and c + 3
#include "timing.h"

  TEST_BEGIN
  T_SETUP

  // Load: the third cycle after it issues nothing
  T_START
  lw a0, 0(s3)
  addi a1, a2, 1
  addi a3, a4, 1
  addi a5, a6, 1
  T_CHECK 4, 2

  // Load use falls on the frozen cycle
  T_START
  lw a0, 0(s3)
  addi a1, a0, 1
  T_CHECK 5, 3

  // Store: a WB redirect to the next instruction, which issues 7 cycles
  // after the store (its two frozen cycles lie inside that gap)
  li a0, 0x12345678
  T_START
  sw a0, 8(s3)
  addi a1, a2, 1
  addi a3, a4, 1
  addi a5, a6, 1
  T_CHECK 10, 4

  // An instruction may issue before the frozen cycle
  T_START
  lw a0, 0(s3)
  T_CHECK 2, 5

  // Two loads in a row
  T_START
  lw a0, 0(s3)
  lw a1, 8(s3)
  addi a2, a3, 1
  addi a4, a5, 1
  addi a6, a7, 1
  addi t0, t1, 1
  T_CHECK 7, 6
  CHECK_EQ a1, 0x12345678, 7

  // Store, then a DTCM load that pairs with the refetched addi
  T_START
  sw a0, 16(s3)
  addi a1, a2, 1
  lw a2, 0(s2)
  T_CHECK 9, 8

  // Byte and halfword loads
  T_START
  lbu a0, 3(s3)
  lh a1, 6(s3)
  T_CHECK 5, 9
  CHECK_EQ a0, 0x11, 10
  CHECK_EQ a1, 0x2222, 11

  // Store, then read back
  li a0, 0x0badcafe
  T_START
  sw a0, 24(s3)
  lw a1, 24(s3)
  T_CHECK 9, 12
  CHECK_REG a0, a1, 13

  // Accesses to DTCM freeze nothing
  T_START
  lw a0, 0(s2)
  addi a1, a2, 1
  addi a3, a4, 1
  addi a5, a6, 1
  T_CHECK 3, 14

  TEST_PASS

  T_BUFFERS
