# Halt and resume at several points: in a divide, twice, right after a taken
# branch, and again right after a resume; register access while halted and
# while running
# tb-args: +dbg=halt:65,r:dpc,r:dcsr,r:x10,r:x11,r:x12,r:mcycle,r:minstret,r:mstatus,r:misa,r:tselect,r:2000,w:mimpid:5,r:1020,w:x9:5ec0de,r:x9,w:x0:1234,r:x0,w:dscratch0:a5a5a5a5,r:dscratch0,w:dpc:8000013d,r:dpc,w:dcsr:2,r:dcsr,resume,halt:+10,r:dpc,r:x12,resume,halt:+36,r:dpc,r:x5,r:x6,resume,halt:+3,r:dpc,r:dcsr,resume,halt:+47,r:dpc,r:x28,resume,idle:4,r:x5,w:x9:0,r:dpc
#include "ams_test.h"

TEST_BEGIN
  li s1, 0
  li s2, 0
  li a0, 100000
  li a1, 7
  nop
  nop

  # long divide, halted twice while it runs
divide:
  div a2, a0, a1
  CHECK_EQ a2, 14285, 2

  # short loop with a taken backward branch
  li t0, 12
  li t1, 0
loop:
  addi t1, t1, 3
  addi t0, t0, -1
  bnez t0, loop
  CHECK_EQ t1, 36, 3

  # s1 is written by the debug module in the first halt
  li t2, 0x5EC0DE
  CHECK_REG s1, t2, 4

  # straight-line code for the halts counted from a resume
  li t3, 0
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  CHECK_EQ t3, 8, 5
  csrr t4, minstret
  csrr t5, mcycle
  TEST_PASS
