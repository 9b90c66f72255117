# U-mode entry through mret, work in U-mode, and exit through ecall
#include "ams_test.h"

.macro ENTER_USER label
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  la t0, \label
  csrw mepc, t0
  mret
.endm

TEST_BEGIN
  TRAP_RECORD_ON
  # Whole address space open to U-mode, so an ISA simulator with PMP checks
  # runs the program the same way
  li t0, 0xFFFFFFFF
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0

  # compute and store in U-mode, then ecall back
  TRAP_RESUME_AT user_back_1
  ENTER_USER user_code_1
user_back_1:
  EXPECT_TRAP 8, 0, 2
  CHECK_TRAP_EPC user_ecall_1, 2
  CHECK_EQ a0, 42, 3
  la t0, user_word
  lw a1, 0(t0)
  CHECK_EQ a1, 0x1234, 4

  # M-mode CSRs, mret and a U-mode ebreak trap; the handler steps over each
  ENTER_USER user_code_2
user_back_2:
  .set ams_expected_traps, ams_expected_traps + 4
  EXPECT_TRAP 8, 0, 10
  CHECK_TRAP_EPC user_ecall_2, 10
  CHECK_EQ s5, 3, 11

  # the handler's mret back to M-mode leaves MPP at U
  csrr a2, mstatus
  li t0, AMS_MSTATUS_MPP
  and a2, a2, t0
  CHECK_EQ a2, 0, 5
  TEST_PASS

user_code_1:
  li a0, 40
  addi a0, a0, 2
  la t0, user_word
  li t1, 0x1234
  sw t1, 0(t0)
user_ecall_1:
  ecall

user_code_2:
  li s5, 0
  csrr a0, mscratch
  addi s5, s5, 1
  csrw mscratch, a0
  addi s5, s5, 1
  mret
  ebreak
  addi s5, s5, 1
  # the handler cannot tell the three traps apart from here, so count them
  la t0, ams_trap_log
  lw a1, AMS_LOG_COUNT(t0)
  li t1, 5
  bne a1, t1, user_fail
  lw a1, AMS_LOG_CAUSE(t0)
  li t1, 3
  bne a1, t1, user_fail
  TRAP_RESUME_AT user_back_2
user_ecall_2:
  ecall
user_fail:
  TEST_FAIL 20

  .data
  .align 2
user_word:
  .word 0
