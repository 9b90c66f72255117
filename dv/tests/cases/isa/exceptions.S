# Illegal instructions, breakpoints and environment calls with their mcause and mtval
#include "ams_test.h"

TEST_BEGIN
  TRAP_RECORD_ON

  # ecall from M-mode
ecall_m:
  ecall
  EXPECT_TRAP 11, 0, 2
  CHECK_TRAP_EPC ecall_m, 3

  # ebreak and c.ebreak report the pc
ebreak_32:
  ebreak
  EXPECT_TRAP_AT 3, ebreak_32, ebreak_32, 4
  .option push
  .option rvc
ebreak_16:
  c.ebreak
  .option pop
  EXPECT_TRAP_AT 3, ebreak_16, ebreak_16, 5

  # illegal 32-bit encodings report the instruction bits
illegal_custom:
  .word 0x0000000B
  EXPECT_TRAP 2, 0x0000000B, 10
  CHECK_TRAP_EPC illegal_custom, 11
  .word 0x00004073
  EXPECT_TRAP 2, 0x00004073, 12
  .word 0x02001013
  EXPECT_TRAP 2, 0x02001013, 13
  .word 0x00003003
  EXPECT_TRAP 2, 0x00003003, 14
  .word 0x00003023
  EXPECT_TRAP 2, 0x00003023, 15
  .word 0x00002063
  EXPECT_TRAP 2, 0x00002063, 16
  .word 0x00001067
  EXPECT_TRAP 2, 0x00001067, 17
  .word 0x40001033
  EXPECT_TRAP 2, 0x40001033, 18
  .word 0x04000033
  EXPECT_TRAP 2, 0x04000033, 19
  .word 0x00200073
  EXPECT_TRAP 2, 0x00200073, 20

  # reserved and unsupported compressed encodings, zero-extended in mtval
  .half 0x0000
  EXPECT_TRAP 2, 0x0000, 30
  .half 0x4002
  EXPECT_TRAP 2, 0x4002, 31
  .half 0x6101
  EXPECT_TRAP 2, 0x6101, 32
  .half 0x6081
  EXPECT_TRAP 2, 0x6081, 33
  .half 0x8002
  EXPECT_TRAP 2, 0x8002, 34
  .half 0x9C01
  EXPECT_TRAP 2, 0x9C01, 35
  .half 0x2000
  EXPECT_TRAP 2, 0x2000, 36
  .half 0xE000
  EXPECT_TRAP 2, 0xE000, 37
  .half 0x1082
  EXPECT_TRAP 2, 0x1082, 38
  .half 0x2002
  EXPECT_TRAP 2, 0x2002, 39

  # mstatus across a trap and its mret: MIE comes back from MPIE, MPIE is
  # set and MPP drops to U
  li t0, AMS_MSTATUS_MIE
  csrs mstatus, t0
  ecall
  EXPECT_TRAP 11, 0, 40
  csrr a0, mstatus
  li t0, AMS_MSTATUS_MIE | AMS_MSTATUS_MPIE | AMS_MSTATUS_MPP
  and a0, a0, t0
  CHECK_EQ a0, AMS_MSTATUS_MIE | AMS_MSTATUS_MPIE, 41
  li t0, AMS_MSTATUS_MIE
  csrc mstatus, t0
  TEST_PASS
