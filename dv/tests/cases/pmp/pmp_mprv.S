# MPRV: M-mode loads and stores checked with the privilege in MPP, while
# fetch stays in M-mode; mret into U-mode clears MPRV
# tb-seeds: 1 2
#include "pmp.h"

#define DATA (PMP_PROBE + 0x2000)

.macro NO_NEW_TRAP code
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, ams_expected_traps, \code
.endm

// Loads and stores as U-mode. A trap taken from M-mode sets MPP to M, so
// this comes again after every fault.
.macro DATA_AS_USER
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  li t0, AMS_MSTATUS_MPRV
  csrs mstatus, t0
.endm

.macro DATA_AS_MACHINE
  li t0, AMS_MSTATUS_MPP
  csrs mstatus, t0
.endm

TEST_BEGIN
  TRAP_RECORD_ON
  li s0, DATA
  li t1, 0xC0DE0000
  sw t1, 0(s0)
  li t1, 0xC0DE0004
  sw t1, 4(s0)

  # one word U-mode may read, the next one nothing, and a routine U-mode may
  # not execute
  PMP_ADDR 0, DATA >> 2
  PMP_CFG 0, PMP_NA4 | PMP_R
  PMP_ADDR_AT 1, machine_code, 0
  PMP_CFG 1, PMP_NAPOT | PMP_R
  PMP_USER_MAP
  li a2, 0x11223344

  # MPRV with MPP = U
  DATA_AS_USER
  lw a1, 0(s0)
  CHECK_EQ a1, 0xC0DE0000, 2
  NO_NEW_TRAP 3
  sw a2, 0(s0)
  EXPECT_TRAP 7, DATA, 4
  DATA_AS_USER
  li a1, 0x5A5A5A5A
  lw a1, 4(s0)
  EXPECT_TRAP 5, DATA + 4, 5
  CHECK_EQ a1, 0x5A5A5A5A, 6
  DATA_AS_USER
  sh a2, 6(s0)
  EXPECT_TRAP 7, DATA + 6, 7

  # fetch is not affected: M-mode runs code U-mode could not
  DATA_AS_USER
  li a0, 0
  jal ra, machine_code
  CHECK_EQ a0, 1, 8
  NO_NEW_TRAP 9

  # MPRV with MPP = M
  DATA_AS_MACHINE
  lw a1, 4(s0)
  CHECK_EQ a1, 0xC0DE0004, 10
  sw a2, 0(s0)
  lw a1, 0(s0)
  CHECK_EQ a1, 0x11223344, 11
  NO_NEW_TRAP 12

  # without MPRV, MPP does not matter
  li t0, AMS_MSTATUS_MPRV
  csrc mstatus, t0
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  lw a1, 4(s0)
  CHECK_EQ a1, 0xC0DE0004, 13
  NO_NEW_TRAP 14

  # mret into U-mode clears MPRV
  li t0, AMS_MSTATUS_MPRV
  csrs mstatus, t0
  TRAP_RESUME_AT back_user
  ENTER_USER user_code
user_code:
  ecall
back_user:
  EXPECT_TRAP_AT 8, 0, user_code, 15
  csrr a1, mstatus
  li t0, AMS_MSTATUS_MPRV
  and a1, a1, t0
  CHECK_EQ a1, 0, 16
  TEST_PASS

  .option push
  .option norvc
  .balign 8
machine_code:
  addi a0, a0, 1
  jalr x0, 0(ra)
  .option pop
