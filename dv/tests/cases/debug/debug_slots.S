// Halt, register access, resume and step in slot mode, where slave slots
// freeze the hart: an access that meets a slot is put off, a halt waits for
// the slot to pass and a resume is taken in the next unfrozen cycle
// tb-args: +slot_phase=random +dbg=halt:90,r:dpc,r:dcsr,r:mcycle,r:x9,r:mcycle,r:x5,r:mcycle,r:x6,r:mcycle,r:0fc0,r:mcycle,resume,halt:+5,r:dpc,r:mcycle,resume,halt:+6,r:dpc,r:mcycle,resume,halt:+7,r:dpc,r:mcycle,resume,halt:+8,r:dpc,r:mcycle,resume,halt:+9,r:dpc,r:mcycle,resume,halt:+10,r:dpc,r:mcycle,resume,halt:+11,r:dpc,r:mcycle,resume,halt:+12,r:dpc,r:mcycle,resume,halt:+13,r:dpc,r:mcycle,resume,halt:+4,w:dcsr:7,resume,wait,r:dpc,r:mcycle,resume,wait,r:dpc,r:mcycle,resume,wait,r:dpc,r:mcycle,resume,wait,r:dpc,r:mcycle,resume,wait,r:dpc,r:mcycle,resume,wait,r:dpc,r:mcycle,resume,wait,w:dcsr:3,resume
// tb-seeds: 1 2 3 4
#include "ams_test.h"

#define CSR_MTCMARB 0x7C8

TEST_BEGIN
  li t0, 1
  csrw CSR_MTCMARB, t0
  li s1, 0
  li t0, 40
count_loop:
  addi s1, s1, 1
  addi t1, t1, 3
  addi t0, t0, -1
  bnez t0, count_loop
  CHECK_EQ s1, 40, 2
  csrw CSR_MTCMARB, zero
  TEST_PASS
