// A halt taken while an ecall or a load that faults sits in WB: neither
// commits nor traps, dpc points at it and the resume runs it again
// tb-args: +dbg=halt:62,r:dpc,r:dcsr,r:mcause,r:mepc,resume,halt:+88,r:dpc,r:mcause,r:mtval,r:x6,resume
#include "ams_test.h"

TEST_BEGIN
  TRAP_RECORD_ON
  li s1, 0
  nop
  nop
  nop
first_ecall:
  ecall
  EXPECT_TRAP 11, 0, 2
  li t0, 0x1000
  nop
  nop
faulting_load:
  lw t1, 0(t0)
  EXPECT_TRAP_AT 5, 0x1000, faulting_load, 3
  TEST_PASS
