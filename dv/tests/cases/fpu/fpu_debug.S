# Debug halts inside an fdiv.s and after it, fflags, frm and fcsr read and
# written through the register access port, and single steps over float ops,
# a dynamic-rm op behind a write of frm and an illegal float encoding
# tb-args: +dbg=halt:70,r:dpc,r:1,r:2,r:3,w:2:3,r:3,w:1:1f,r:1,r:x10,resume,halt:+10,r:dpc,r:3,w:3:0,r:3,r:x10,resume,halt:+45,r:dpc,r:x15,w:dcsr:7,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,resume,wait,r:dpc,r:1,r:3,r:x17,w:dcsr:3,resume
#include "fpu.h"

  TEST_BEGIN
  TRAP_RECORD_ON
  li a1, 0x3F800000
  li a2, 0x40400000
  li a3, 0x40000000
  csrwi fflags, FFLAGS_UF
  nop
  nop

  # long divide, halted twice while it runs
halt_divide:
  fdiv.s a0, a1, a2, dyn
  fadd.s a4, a0, a1, dyn
  fmul.s a5, a4, a2, dyn
  li t0, 10
1:
  fadd.s a5, a5, a1
  addi t0, t0, -1
  bnez t0, 1b

  # stepped
step_start:
  fmul.s a5, a4, a2, dyn
  fmadd.s a6, a5, a1, a4
  csrr s2, fflags
  fsrmi 1
  fsqrt.s a7, a6, dyn
  fdiv.s t1, a7, a3
  fcvt.w.s t2, a7
  .word 0x00C5D553  // fadd.s a0, a1, a2 with rm 5
  fsgnjn.s s3, a7, a7
  feq.s s4, a7, s3
  csrr s5, fcsr
  EXPECT_TRAP 2, 0x00C5D553, 2
  TEST_PASS
