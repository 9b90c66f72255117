# Loads and stores to words with an uncorrectable error fault and write nothing
# tb-args: +double=@bad_dtcm,@bad_itcm
#include "ams_test.h"

TEST_BEGIN
  TRAP_RECORD_ON
  li a1, 0x1111
  li a2, 0x2222

  # every byte of the bad DTCM word faults, for loads and for a store's read
  la s0, bad_dtcm
  lw a1, 0(s0)
  EXPECT_TRAP_REG 5, s0, 2
  addi s2, s0, 7
  lbu a1, 7(s0)
  EXPECT_TRAP_REG 5, s2, 3
  addi s2, s0, 4
  sw a2, 4(s0)
  EXPECT_TRAP_REG 7, s2, 4
  sb a2, 1(s0)
  addi s2, s0, 1
  EXPECT_TRAP_REG 7, s2, 5
  CHECK_EQ a1, 0x1111, 6

  # the neighbouring words are fine
  lw a3, -4(s0)
  CHECK_EQ a3, 0x0A0B0C0D, 7
  lw a3, 8(s0)
  CHECK_EQ a3, 0x01020304, 8
  sw a2, 8(s0)
  lw a3, 8(s0)
  CHECK_EQ a3, 0x2222, 9

  # the same for a data word in ITCM
  la s1, bad_itcm
  lh a1, 2(s1)
  addi s2, s1, 2
  EXPECT_TRAP_REG 5, s2, 10
  sh a2, 6(s1)
  addi s2, s1, 6
  EXPECT_TRAP_REG 7, s2, 11
  lw a3, 8(s1)
  CHECK_EQ a3, 0x55667788, 12
  TEST_PASS

  .align 3
bad_itcm:
  .word 0x11223344, 0x55667788
  .word 0x55667788, 0

  .data
  .align 3
  .word 0, 0x0A0B0C0D
bad_dtcm:
  .word 0x99999999, 0x88888888
  .word 0x01020304, 0
