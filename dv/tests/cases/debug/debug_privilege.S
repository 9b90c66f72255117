// dcsr.prv: a resume with prv 0 continues in U-mode, machine CSRs stay
// reachable through the port while a U-mode hart is halted, and an invalid
// prv keeps the old one
// tb-args: +dbg=halt:100,r:dcsr,w:dcsr:2,r:dcsr,w:dcsr:0,r:dcsr,w:x9:1,r:mstatus,resume,halt:+40,r:dcsr,r:dpc,r:mstatus,r:mepc,w:mscratch:1234,r:mscratch,w:x9:2,resume
#include "ams_test.h"

TEST_BEGIN
  TRAP_RECORD_ON
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0
  li s1, 0

  // the debug module halts this spin and resumes it in U-mode
m_spin:
  beqz s1, m_spin

  // U-mode from here: the second halt sets s1 to 2
u_spin:
  li t0, 2
  bne s1, t0, u_spin
  csrr a0, mstatus
  EXPECT_TRAP 2, 0x30002573, 2
  TRAP_RESUME_AT back_in_m
  ecall
back_in_m:
  EXPECT_TRAP 8, 0, 3
  TEST_PASS
