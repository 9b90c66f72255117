# Misaligned loads and stores trap with the address and write nothing
#include "ams_test.h"

.macro MIS_LOAD op, offset, cause, code
  \op a1, \offset(s0)
  addi s3, s0, \offset
  EXPECT_TRAP_REG \cause, s3, \code
.endm

TEST_BEGIN
  TRAP_RECORD_ON
  la s0, misaligned_buffer
  li a1, 0x77777777
  la s1, misaligned_words
  li a2, 0x11223344
  sw a2, 0(s0)
  sw a2, 4(s0)

  MIS_LOAD lh, 1, 4, 2
  MIS_LOAD lhu, 3, 4, 3
  MIS_LOAD lw, 1, 4, 4
  MIS_LOAD lw, 2, 4, 5
  MIS_LOAD lw, 3, 4, 6
  CHECK_EQ a1, 0x77777777, 7

  li a3, 0xAAAAAAAA
  sh a3, 1(s0)
  addi s3, s0, 1
  EXPECT_TRAP_REG 6, s3, 10
  sw a3, 2(s0)
  addi s3, s0, 2
  EXPECT_TRAP_REG 6, s3, 11
  sw a3, 7(s0)
  addi s3, s0, 7
  EXPECT_TRAP_REG 6, s3, 12
  lw a4, 0(s0)
  CHECK_EQ a4, 0x11223344, 13
  lw a4, 4(s0)
  CHECK_EQ a4, 0x11223344, 14

  # misaligned in ITCM and outside the map: misaligned wins
misaligned_words_load:
  lw a1, 2(s1)
  EXPECT_TRAP_AT 4, misaligned_words + 2, misaligned_words_load, 20
  li s2, 0x00000001
  lh a1, 0(s2)
  EXPECT_TRAP 4, 0x00000001, 21
  li s2, 0x40000002
  sw a3, 0(s2)
  EXPECT_TRAP 6, 0x40000002, 22

  # bytes are never misaligned
  lb a5, 3(s0)
  CHECK_EQ a5, 0x11, 30
  sb a3, 7(s0)
  lw a4, 4(s0)
  CHECK_EQ a4, 0xAA223344, 31
  TEST_PASS

  .align 3
misaligned_words:
  .word 0x01020304, 0x05060708

  .data
  .align 3
misaligned_buffer:
  .space 8
