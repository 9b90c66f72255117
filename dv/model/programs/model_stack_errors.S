// Frame errors: a bad base at the take, a locked PMP entry that denies the
// high word of DW4, a double error in DW3 of a frame that the handler
// switched to, and a misaligned x2 at the stacked mret.
// tb-args: +irq=300:1:1,310:1:0,600:1:1,610:1:0,900:1:1,910:1:0,1300:1:1,1310:1:0 +double=@alt_dw3
#include "stack.h"

// Log of the fault handler: mcause, mtval, mepc, x2, mstack, mcycle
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
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x30
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  mv s5, sp
  li s3, 0
  li s6, 0
  FRAME_PATTERN
  csrsi mstatus, AMS_MSTATUS_MIE

  // A bad base: x2 8 bytes off the 16-byte grid
  addi sp, s5, -8
  WAIT_FAULT 1
  CHECK_LOG 1, 0, 7, 10
  CHECK_LOG 1, 1, 0x80107FE8 - FRAME_BYTES, 11
  CHECK_LOG 1, 3, 0x80107FE8, 12
  CHECK_LOG 1, 4, MSTACK_EN, 13

  // DW4's high word is in a locked read-only entry
  la t0, deny_top - FRAME_BYTES + 36
  srli t0, t0, 2
  csrw pmpaddr0, t0
  li t0, 0x91
  csrw pmpcfg0, t0
  la sp, deny_top
  WAIT_FAULT 2
  CHECK_LOG 2, 0, 7, 20
  la s8, deny_top - FRAME_BYTES + 32
  la s10, fault_log + 4 * LOG_WORDS + 4
  lw s9, 0(s10)
  CHECK_REG s9, s8, 21
  CHECK_LOG 2, 4, MSTACK_EN, 22
  la s10, deny_top - FRAME_BYTES
  lw s9, 24(s10)
  CHECK_IS s9, 0x0A00000A, 23
  lw s9, 32(s10)
  CHECK_IS s9, 0, 24

  // The handler moves x2 to a frame with a double error in DW3
  li s6, 1
  mv sp, s5
  FRAME_PATTERN
  WAIT_FAULT 3
  CHECK_LOG 3, 0, 5, 30
  la s8, alt_dw3
  la s10, fault_log + 8 * LOG_WORDS + 4
  lw s9, 0(s10)
  CHECK_REG s9, s8, 31
  CHECK_LOG 3, 4, MSTACK_EN | MSTACK_PFRAME, 32
  la s8, alt_frame
  la s10, fault_log + 8 * LOG_WORDS + 12
  lw s9, 0(s10)
  CHECK_REG s9, s8, 33
  la s10, regs_log
  lw s9, 0(s10)
  CHECK_IS s9, 0x21, 34
  lw s9, 12(s10)
  CHECK_IS s9, 0x27, 35
  lw s9, 16(s10)
  CHECK_IS s9, -1, 36

  // The handler leaves x2 8 bytes off the grid for its mret
  li s6, 2
  mv sp, s5
  csrwi MSTACK, MSTACK_EN
  WAIT_FAULT 4
  CHECK_LOG 4, 0, 5, 40
  CHECK_LOG 4, 1, 0x80107FA8, 41
  CHECK_LOG 4, 3, 0x80107FA8, 42
  CHECK_LOG 4, 4, MSTACK_EN | MSTACK_PFRAME, 43
  TEST_PASS

  .balign 8
handler:
  FRAME_CLOBBER
  beqz s6, 1f
  la sp, alt_frame
  li t0, 1
  beq s6, t0, 1f
  la sp, 0x80107FA8
1:
  mret

  // Log the fault, put x2 and the level back and resume the thread
  .balign 8
fault:
  la s8, regs_log
  sw x1, 0(s8)
  sw x5, 4(s8)
  sw x6, 8(s8)
  sw x7, 12(s8)
  sw x10, 16(s8)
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

  .balign 4
vectors:
  .word irq_unexpected, handler

  .section .data
  .balign 16
deny_frame:
  .space 80
deny_top:
alt_frame:
  .word 0, ST_MPIE | ST_MPP_M | ST_PMPP_M
  .word 0x21, 0x25, 0x26, 0x27
alt_dw3:
  .word 0x2A, 0x2B
  .space 48
fault_log:
  .space 4 * LOG_WORDS * 4
regs_log:
  .space 20

  IRQ_LOG 4
