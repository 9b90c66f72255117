// Body of the reset programs: one stacked entry and return that a core or
// system reset cuts in the frame writes or in the reads, after which the
// program reruns from the start. Everything it reads it has written in the
// same run, and its flag lives in bss, which the rerun clears as the model
// expects. The take falls in cycle 604, and the handler's mret reaches WB
// about twenty cycles later.
#ifndef STACK_RESET_H
#define STACK_RESET_H

#include "stack.h"

#define SEED_T 0x09000000
#define FCSR_T 0x2D

.macro STACK_RESET_BODY
  TEST_BEGIN
  IRQ_INIT vectors
  csrsi MIRQTRIG0, 2
  li t0, 0x50
  csrw MIRQPRIO0, t0
  csrsi MIRQEN0, 2
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN
  li t0, FCSR_T
  csrw CSR_FCSR, t0
  mv s1, sp
  la s3, reset_flag
  li s5, 1
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
spin:
  lw s4, 0(s3)
  beqz s4, spin
spin_end:

  CHECK_FRAME_REGS SEED_T, 2
  CHECK_REG sp, s1, 3
  csrr s4, CSR_FCSR
  SCHECK s4, FCSR_T, 4
  csrr s4, MSTACK
  SCHECK s4, MSTACK_EN, 5
  csrr s4, MIRQLEVEL
  SCHECK s4, 0, 6

  // The frame of this run is still below x2
  addi s6, sp, -FRAME_BYTES
  lw t0, FR_MEPC(s6)
  la t1, spin
  bltu t0, t1, 1f
  la t1, spin_end
  bltu t0, t1, 2f
1:
  TEST_FAIL 7
2:
  CHECK_WORD s6, FR_STATUS, STATUS_WORD(1, PRIV_M, 0, 0, 0, 0, 0, PRIV_M), 8
  CHECK_FRAME_WORDS s6, SEED_T, 9
  CHECK_WORD s6, FR_FCSR, FCSR_T, 10
  CHECK_WORD s6, FR_ZERO, 0, 11
  TEST_PASS

  // Short and fixed, so that the mret's reads fall where the reset expects
  .balign 8
handler:
  xori ra, ra, -1
  xori t0, t0, -1
  xori t1, t1, -1
  xori t2, t2, -1
  xori a0, a0, -1
  xori a1, a1, -1
  xori a2, a2, -1
  xori a3, a3, -1
  xori a4, a4, -1
  xori a5, a5, -1
  xori a6, a6, -1
  xori a7, a7, -1
  xori t3, t3, -1
  xori t4, t4, -1
  xori t5, t5, -1
  xori t6, t6, -1
  sw s5, 0(s3)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  .section .bss
  .balign 4
  .globl irq_log
irq_log:
reset_flag:
  .word 0
.endm

#endif
