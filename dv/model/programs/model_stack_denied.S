// A bad base with a bad vector entry, where the frame fault still follows
// the vector fault, and a stacked mret whose read of DW5 a locked
// PMP entry denies, after DW1 to DW4 reached the registers.
// tb-args: +irq=300:2:1,310:2:0,600:1:1,610:1:0 +double=@bad_vector
#include "stack.h"

#define LOG_WORDS 6

.macro WAIT_FAULT n
  li s4, \n
  la s7, 96f
96:
  bne s3, s4, 96b
.endm

.macro CHECK_LOG n, word, value, code
  la s10, fault_log + 4 * LOG_WORDS * (\n - 1) + 4 * \word
  lw s9, 0(s10)
  CHECK_IS s9, \value, \code
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  SET_TRAP fault
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x530
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  mv s5, sp
  li s3, 0
  FRAME_PATTERN
  csrsi mstatus, AMS_MSTATUS_MIE

  // x2 off the grid and a bad vector entry for source 2
  addi sp, s5, -8
  WAIT_FAULT 1
  CHECK_LOG 1, 0, 7, 10
  CHECK_LOG 1, 1, 0x80107FE8 - FRAME_BYTES, 11
  CHECK_LOG 1, 3, 0x80107FE8, 12
  CHECK_LOG 1, 4, MSTACK_EN, 13

  // Source 1's handler locks DW5's low word against reads
  mv sp, s5
  FRAME_PATTERN
  WAIT_FAULT 2
  CHECK_LOG 2, 0, 5, 20
  CHECK_LOG 2, 1, 0x80107FA0 + 40, 21
  CHECK_LOG 2, 3, 0x80107FA0, 22
  CHECK_LOG 2, 4, MSTACK_EN | MSTACK_PFRAME, 23
  la s10, regs_log
  lw s9, 0(s10)
  CHECK_IS s9, 0x01000001, 24
  lw s9, 28(s10)
  CHECK_IS s9, 0x0D00000D, 25
  lw s9, 32(s10)
  CHECK_IS s9, -1, 26
  TEST_PASS

  .balign 8
handler:
  FRAME_CLOBBER
  la t0, 0x80107FA0 + 40
  srli t0, t0, 2
  csrw pmpaddr0, t0
  li t0, 0x90
  csrw pmpcfg0, t0
  FRAME_CLOBBER
  mret

  .balign 8
fault:
  la s8, regs_log
  sw x1, 0(s8)
  sw x5, 4(s8)
  sw x6, 8(s8)
  sw x7, 12(s8)
  sw x10, 16(s8)
  sw x11, 20(s8)
  sw x12, 24(s8)
  sw x13, 28(s8)
  sw x14, 32(s8)
  la t0, fault_log
  slli t1, s3, 3
  add t0, t0, t1
  slli t1, s3, 4
  add t0, t0, t1
  csrr t1, mcause
  sw t1, 0(t0)
  csrr t1, mtval
  sw t1, 4(t0)
  csrr t1, mepc
  sw t1, 8(t0)
  sw sp, 12(t0)
  csrr t1, MSTACK
  sw t1, 16(t0)
  mv sp, s5
  csrwi MIRQLEVEL, 0
  csrw mepc, s7
  li t0, AMS_MSTATUS_MPIE
  csrs mstatus, t0
  addi s3, s3, 1
  mret

  IRQ_UNEXPECTED

  .balign 8
vectors:
  .word irq_unexpected, handler
bad_vector:
  .word handler, handler

  .section .data
  .balign 8
fault_log:
  .space 4 * LOG_WORDS * 4
regs_log:
  .space 40

  IRQ_LOG 4
