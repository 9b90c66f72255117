# ebreak and c.ebreak: the breakpoint exception with the enables clear, debug
# mode in M-mode and U-mode with dcsr.ebreakm and dcsr.ebreaku set, and the
# resume past them
# tb-args: +dbg=halt:250,r:dpc,w:dcsr:8003,r:dcsr,w:x9:1,resume,wait,r:dpc,r:dcsr,r:mcause,r:mepc,w:dpc:@m_ebreak_done,w:dcsr:9003,resume,wait,r:dpc,r:dcsr,w:dpc:@c_ebreak_done,resume,wait,r:dpc,r:dcsr,r:mstatus,r:x18,w:dpc:@u_ebreak_done,w:dcsr:8000,resume
#include "ams_test.h"

TEST_BEGIN
  TRAP_RECORD_ON
  li s1, 0
  li s2, 0

  # enables clear: the usual exception
first_ebreak:
  ebreak
  EXPECT_TRAP_AT 3, first_ebreak, first_ebreak, 2

  # the debug module halts the spin, sets dcsr.ebreakm and s1
wait_debugger:
  beqz s1, wait_debugger

  # M-mode, 32-bit and compressed
m_ebreak:
  ebreak
  addi s2, s2, 100
m_ebreak_done:
  addi s2, s2, 1
  .option push
  .option rvc
c_ebreak:
  c.ebreak
  .option pop
c_ebreak_done:
  addi s2, s2, 2
  CHECK_EQ s2, 3, 3

  # U-mode through a NAPOT entry that opens the whole map
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  mret

user_done:
  # the ebreak with ebreaku clear and the ecall
  .set ams_expected_traps, ams_expected_traps + 1
  EXPECT_TRAP 8, 0, 4
  CHECK_EQ s2, 0x3007, 5
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, 3, 6
  TEST_PASS

user_code:
  addi s2, s2, 4
  .option push
  .option rvc
u_ebreak:
  c.ebreak
  .option pop
  addi s2, s2, 0x100
u_ebreak_done:
  # ebreaku is clear again: the exception, handled in M-mode
  ebreak
  li t1, 0x3000
  add s2, s2, t1
  TRAP_RESUME_AT user_done
  ecall
