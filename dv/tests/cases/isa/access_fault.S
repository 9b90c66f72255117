# Loads, stores and fetches outside the address map fault with the address
#include "ams_test.h"

.macro FAULT_LOAD address, code
  li s0, \address
  lw a1, 0(s0)
  EXPECT_TRAP 5, \address, \code
.endm

.macro FAULT_STORE address, code
  li s0, \address
  sw a2, 0(s0)
  EXPECT_TRAP 7, \address, \code
.endm

TEST_BEGIN
  TRAP_RECORD_ON
  li a1, 0x5555
  li a2, 0x6666

  # data accesses around both TCMs and in peripheral space
  FAULT_LOAD 0x00000000, 2
  FAULT_LOAD 0x40000000, 3
  FAULT_LOAD 0x7FFFFFFC, 4
  FAULT_LOAD 0x80010000, 5
  FAULT_LOAD 0x800FFFFC, 6
  FAULT_LOAD 0x80108000, 7
  FAULT_LOAD 0xFFFFFFFC, 8
  CHECK_EQ a1, 0x5555, 9
  FAULT_STORE 0x00000000, 10
  FAULT_STORE 0x40000000, 11
  FAULT_STORE 0x80010000, 12
  FAULT_STORE 0x80108000, 13
  li s0, 0x80100000
  lb a3, -1(s0)
  EXPECT_TRAP 5, 0x800FFFFF, 14
  sb a3, 0x7FF(s0)
  lbu a3, 0x7FF(s0)
  CHECK_EQ a3, 0, 15

  # the last words of each TCM are reachable
  li s0, 0x8000FFFC
  lw a3, 0(s0)
  li s0, 0x80107FFC
  sw a2, 0(s0)
  lw a3, 0(s0)
  CHECK_EQ a3, 0x6666, 16

  # fetch from DTCM and from address 0
  TRAP_RESUME_AT fetch_back_1
  la t0, dtcm_code
  jr t0
fetch_back_1:
  EXPECT_TRAP_AT 1, dtcm_code, dtcm_code, 20
  TRAP_RESUME_AT fetch_back_2
  jalr zero, 0(zero)
fetch_back_2:
  EXPECT_TRAP 1, 0, 21

  # a 32-bit instruction whose upper half lies past the end of ITCM faults
  # with mtval = pc + 2; a compressed one at the same place runs
  li s0, 0x8000FFFE
  li t0, 0x0013
  sh t0, 0(s0)
  fence.i
  TRAP_RESUME_AT fetch_back_3
  jr s0
fetch_back_3:
  EXPECT_TRAP 1, 0x80010000, 22
  CHECK_TRAP_EPC 0x8000FFFE, 23
  li t0, 0x0001
  sh t0, 0(s0)
  fence.i
  TRAP_RESUME_AT fetch_back_4
  jr s0
fetch_back_4:
  EXPECT_TRAP 1, 0x80010000, 24
  TEST_PASS

  .data
  .align 2
dtcm_code:
  .word 0x00000013
