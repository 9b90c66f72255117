# Single step through a short loop with a divide, a load, a store, a wfi and
# a taken and a not-taken branch, then into a trap handler, where halt
# requests meet a step before its instruction issues and in its halt cycle
# tb-args: +dbg=halt:61,w:dcsr:7,r:dcsr,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,r:x12,r:minstret,resume,wait,r:dpc,resume,wait,r:dpc,r:x13,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,resume,wait,r:dpc,r:dcsr,r:mcause,r:mepc,resume,halt:+3,r:dcsr,r:dpc,resume,halt:+8,r:dcsr,r:dpc,w:dcsr:3,resume
#include "ams_test.h"

TEST_BEGIN
  TRAP_RECORD_ON
  li s1, 0
  li t0, 2
  li a0, 1000
  li a1, 10
  la s2, step_data
step_loop:
  addi s1, s1, 1
  div a2, a0, a1
  sw a2, 0(s2)
  lw a3, 0(s2)
  wfi
  addi t0, t0, -1
  bnez t0, step_loop
  CHECK_EQ s1, 2, 2
  CHECK_EQ a3, 100, 3
  ecall
  EXPECT_TRAP 11, 0, 4
  TEST_PASS

  .data
  .align 2
step_data:
  .word 0
