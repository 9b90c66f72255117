# Loads and stores of every size to DTCM and ITCM, sign extension and byte lanes
#include "ams_test.h"

TEST_BEGIN
  la s0, dtcm_buffer
  la s1, itcm_buffer

  # word, half and byte loads with sign and zero extension
  li a0, 0x8081F2F3
  sw a0, 0(s0)
  lw a1, 0(s0)
  CHECK_EQ a1, 0x8081F2F3, 2
  lb a1, 0(s0)
  CHECK_EQ a1, 0xFFFFFFF3, 3
  lbu a1, 0(s0)
  CHECK_EQ a1, 0xF3, 4
  lb a1, 3(s0)
  CHECK_EQ a1, 0xFFFFFF80, 5
  lbu a1, 2(s0)
  CHECK_EQ a1, 0x81, 6
  lh a1, 0(s0)
  CHECK_EQ a1, 0xFFFFF2F3, 7
  lhu a1, 2(s0)
  CHECK_EQ a1, 0x8081, 8
  lh a1, 2(s0)
  CHECK_EQ a1, 0xFFFF8081, 9

  # byte and half stores touch only their lanes
  li a0, 0x11223344
  sw a0, 4(s0)
  li a2, 0xAA
  sb a2, 5(s0)
  lw a1, 4(s0)
  CHECK_EQ a1, 0x1122AA44, 10
  li a2, 0xBBCC
  sh a2, 6(s0)
  lw a1, 4(s0)
  CHECK_EQ a1, 0xBBCCAA44, 11
  li a2, 0x12345678
  sb a2, 4(s0)
  sh a2, 8(s0)
  lw a1, 4(s0)
  CHECK_EQ a1, 0xBBCCAA78, 12
  lhu a1, 8(s0)
  CHECK_EQ a1, 0x5678, 13

  # store then load of the next word and of the same word
  li a0, 0x01020304
  sw a0, 12(s0)
  lw a1, 12(s0)
  sw a1, 16(s0)
  lw a2, 16(s0)
  CHECK_EQ a2, 0x01020304, 14

  # negative offsets and the upper end of DTCM below the stack
  addi s2, s0, 64
  li a0, 0xCAFEF00D
  sw a0, -4(s2)
  lw a1, 60(s0)
  CHECK_EQ a1, 0xCAFEF00D, 15
  li s3, 0x80106FFC
  sw a0, 0(s3)
  lw a1, 0(s3)
  CHECK_EQ a1, 0xCAFEF00D, 16

  # ITCM data: read constants, write and read back
  la s4, itcm_table
  lw a1, 0(s4)
  CHECK_EQ a1, 0xDEADBEEF, 20
  lhu a1, 4(s4)
  CHECK_EQ a1, 0x1234, 21
  lb a1, 6(s4)
  CHECK_EQ a1, 0xFFFFFF80, 22
  li a0, 0x5A5A5A5A
  sw a0, 0(s1)
  sh a0, 6(s1)
  sb a0, 5(s1)
  lw a1, 0(s1)
  CHECK_EQ a1, 0x5A5A5A5A, 23
  lw a1, 4(s1)
  CHECK_EQ a1, 0x5A5A5A00, 24

  # loads and stores back to back, paired with ALU work
  li a0, 7
  sw a0, 20(s0)
  addi a0, a0, 1
  sw a0, 24(s0)
  lw a1, 20(s0)
  lw a2, 24(s0)
  add a3, a1, a2
  CHECK_EQ a3, 15, 30
  TEST_PASS

  .section .rodata
  .align 3
itcm_table:
  .word 0xDEADBEEF
  .half 0x1234
  .byte 0x80, 0x00

  .text
  .align 3
itcm_buffer:
  .word 0, 0

  .data
  .align 3
dtcm_buffer:
  .space 64
