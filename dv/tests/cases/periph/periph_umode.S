// AxPROT shows the data privilege: U-mode accesses, M-mode ones, and M-mode
// ones under MPRV with MPP at U or M. The testbench compares every AxPROT
// with the model.
// tb-args: +periph_mem=40000000:40000fff +periph_slverr=40001000:400010ff +periph_decerr=40000f00:40000fff +periph_latency=2
#include "periph.h"

  TEST_BEGIN
  TRAP_RECORD_ON
  P_SETUP
  // Whole address space open to U-mode, for when the PMP checks are built
  li t0, 0xFFFFFFFF
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0

  // M-mode
  li a1, 0x11111111
  sw a1, 0(s1)
  lw a0, 0(s1)
  CHECK_EQ a0, 0x11111111, 2

  // U-mode: loads and stores of each size, a fault, then back by ecall
  ENTER_USER user_code
user_back:
  .set ams_expected_traps, ams_expected_traps + 1
  EXPECT_TRAP 8, 0, 3
  CHECK_EQ a0, 0x22223344, 4
  CHECK_EQ a2, 0x44, 5
  CHECK_EQ a3, 0x2222, 6
  CHECK_EQ a4, 0x7777, 7

  // MPRV with MPP at U: data accesses run as U-mode
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  li t0, AMS_MSTATUS_MPRV
  csrs mstatus, t0
  li a1, 0x55555555
  sw a1, 8(s1)
  lhu a0, 8(s1)
  CHECK_EQ a0, 0x5555, 8

  // MPRV with MPP at M: M-mode again
  li t0, AMS_MSTATUS_MPP
  csrs mstatus, t0
  sb a1, 12(s1)
  lbu a0, 12(s1)
  CHECK_EQ a0, 0x55, 9
  li t0, AMS_MSTATUS_MPRV
  csrc mstatus, t0
  lw a0, 4(s1)
  CHECK_EQ a0, 0x2222, 10
  TEST_PASS

user_code:
  li a1, 0x22222222
  sw a1, 0(s1)
  li a1, 0x33
  sb a1, 1(s1)
  li a1, 0x44
  sb a1, 0(s1)
  lw a0, 0(s1)
  lbu a2, 0(s1)
  li a1, 0x2222
  sh a1, 4(s1)
  lhu a3, 4(s1)
  // SLVERR in U-mode: the handler steps over the load and returns to U-mode
  li a4, 0x7777
  lw a4, 0(s3)
  TRAP_RESUME_AT user_back
  ecall

  P_BUFFERS
