// SLVERR and DECERR answers: precise access faults with mtval the address,
// no register written and nothing younger done, handler after the response
// tb-args: +periph_mem=40000000:40000fff +periph_slverr=40001000:400010ff +periph_decerr=40000f00:40000fff +periph_latency=3
#include "periph.h"

#define LATENCY 3

  TEST_BEGIN
  TRAP_RECORD_ON
  P_SETUP
  li a0, 0x5555
  li a1, 0x6666

  // Loads of every size from the SLVERR range, the DECERR hole and unmapped
  // space write no register
  lw a0, 0(s3)
  EXPECT_TRAP 5, PERIPH_SLVERR, 2
  lh a0, 2(s3)
  EXPECT_TRAP 5, PERIPH_SLVERR + 2, 3
  lbu a0, 3(s3)
  EXPECT_TRAP 5, PERIPH_SLVERR + 3, 4
  lw a0, 4(s4)
  EXPECT_TRAP 5, PERIPH_DECERR + 4, 5
  lhu a0, 6(s4)
  EXPECT_TRAP 5, PERIPH_DECERR + 6, 6
  lb a0, 1(s5)
  EXPECT_TRAP 5, PERIPH_UNMAPPED + 1, 7
  CHECK_EQ a0, 0x5555, 8

  // A load whose base is its destination leaves the base alone
  mv t0, s3
  lw t0, 8(t0)
  EXPECT_TRAP 5, PERIPH_SLVERR + 8, 9
  CHECK_REG t0, s3, 10

  // Stores of every size
  sw a1, 12(s3)
  EXPECT_TRAP 7, PERIPH_SLVERR + 12, 11
  sh a1, 14(s4)
  EXPECT_TRAP 7, PERIPH_DECERR + 14, 12
  sb a1, 3(s5)
  EXPECT_TRAP 7, PERIPH_UNMAPPED + 3, 13

  // A DTCM store right behind a faulting load or store does not write
  li t1, 0x77
  sw zero, 0(s2)
  TRAP_RESUME_AT 1f
  lw a0, 0(s3)
  sw t1, 0(s2)
1:
  EXPECT_TRAP 5, PERIPH_SLVERR, 14
  lw t2, 0(s2)
  CHECK_EQ t2, 0, 15
  TRAP_RESUME_AT 2f
  sw a1, 0(s4)
  sw t1, 0(s2)
2:
  EXPECT_TRAP 7, PERIPH_DECERR, 16
  lw t2, 0(s2)
  CHECK_EQ t2, 0, 17

  // A DTCM load right behind does not write its register either
  li a2, 0x2222
  TRAP_RESUME_AT 3f
  lw a0, 0(s3)
  lw a2, 0(s2)
3:
  EXPECT_TRAP 5, PERIPH_SLVERR, 18
  CHECK_EQ a2, 0x2222, 19

  // Beside the faulting access in its pair: the older partner commits, the
  // younger one does not
  li a2, 0
  TRAP_RESUME_AT 4f
  addi a2, a2, 1
  lw a0, 0(s3)
4:
  EXPECT_TRAP 5, PERIPH_SLVERR, 20
  CHECK_EQ a2, 1, 21
  li a2, 0
  TRAP_RESUME_AT 5f
  lw a0, 0(s3)
  addi a2, a2, 1
5:
  EXPECT_TRAP 5, PERIPH_SLVERR, 22
  CHECK_EQ a2, 0, 23

  // The memory still answers after the errors
  sw a1, 0(s1)
  lw a0, 0(s1)
  CHECK_EQ a0, 0x6666, 24

  // The trap is taken when the registered response reaches WB: a load
  // issued in c0 + 1 has its WB cycle in c0 + 4, the response in
  // c0 + 4 + LATENCY, the trap a cycle later and the handler's first
  // instruction four cycles after the trap, reading mcycle three after that
  SET_TRAP timed_handler
  P_START
  lw a0, 0(s3)
  CHECK_EQ t3, 9 + LATENCY, 25
  P_START
  sb a1, 0(s5)
  CHECK_EQ t3, 9 + LATENCY, 26

  // A misaligned access to the SLVERR range traps as misaligned, at once
  P_START
  lw a0, 2(s3)
  CHECK_EQ t3, 8, 27
  csrr t4, mcause
  CHECK_EQ t4, 4, 28
  TEST_PASS

  .balign 4
timed_handler:
  csrr t3, mcycle
  sub t3, t3, s0
  csrr t4, mepc
  addi t4, t4, 4
  csrw mepc, t4
  mret

  P_BUFFERS
