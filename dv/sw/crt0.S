# Start-up code shared by every test program
#include "ams_test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  # Known register state, since the register file starts random
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0

  la sp, __stack_top
  la t0, ams_default_trap
  csrw mtvec, t0

  # Clear bss
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sw zero, 0(t0)
  addi t0, t0, 4
  j 1b
2:
  li t0, 0
  li t1, 0

  call main

  # Result of main goes to tohost
  la t0, tohost
  sw a0, 0(t0)
3:
  j 3b

# Unexpected trap: report 0x100 plus mcause
  .align 2
  .globl ams_default_trap
ams_default_trap:
  csrr t6, mcause
  andi t6, t6, 0x1f
  addi t6, t6, 0x100
  la t5, tohost
  sw t6, 0(t5)
4:
  j 4b

# Recording trap handler for tests that expect exceptions. It logs mcause,
# mtval and mepc, bumps the count, then resumes at ams_trap_resume when that
# is set (in M-mode) or else after the trapping instruction.
  .align 2
  .globl ams_trap_record
ams_trap_record:
  csrw mscratch, t0
  la t0, ams_trap_save
  sw t1, 0(t0)
  sw t2, 4(t0)
  la t0, ams_trap_log
  lw t1, AMS_LOG_COUNT(t0)
  addi t1, t1, 1
  sw t1, AMS_LOG_COUNT(t0)
  csrr t1, mcause
  sw t1, AMS_LOG_CAUSE(t0)
  csrr t1, mtval
  sw t1, AMS_LOG_TVAL(t0)
  csrr t1, mepc
  sw t1, AMS_LOG_EPC(t0)

  lw t2, AMS_LOG_RESUME(t0)
  beqz t2, 5f
  sw zero, AMS_LOG_RESUME(t0)
  csrw mepc, t2
  li t2, AMS_MSTATUS_MPP
  csrs mstatus, t2
  j 7f
5:
  # Step over the trapping instruction
  lhu t2, 0(t1)
  andi t2, t2, 3
  addi t1, t1, 2
  li t0, 3
  bne t2, t0, 6f
  addi t1, t1, 2
6:
  csrw mepc, t1
7:
  la t0, ams_trap_save
  lw t1, 0(t0)
  lw t2, 4(t0)
  csrr t0, mscratch
  mret

  .section .bss
  .align 3
  .globl ams_trap_log
ams_trap_log:
  .space AMS_LOG_BYTES
ams_trap_save:
  .space 8
