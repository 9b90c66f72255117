// Entry from U-mode: the frame goes below mscratch, which takes the user's
// x2, and the stacked mret exchanges them back and returns to U with every
// frame register restored. An ecall from U then shows mscratch in place.
// tb-args: +irq=700:1:1,701:1:0
#include "stack.h"
#include "../pmp/pmp.h"

#define SEED_U 0x0C000000
#define FCSR_U 0x4A
#define M_TOP 0x80107FF0

  TEST_BEGIN
  IRQ_INIT vectors
  la t0, ecall_handler
  csrw mtvec, t0
  csrsi MIRQTRIG0, 2
  li t0, 0x70
  csrw MIRQPRIO0, t0
  csrsi MIRQEN0, 2
  csrwi MSTACK, MSTACK_EN
  PMP_USER_MAP
  MSTATUS_KNOWN
  li t0, AMS_MSTATUS_MPIE
  csrs mstatus, t0
  li t0, M_TOP
  CHECK_REG sp, t0, 2
  csrw mscratch, sp
  la sp, user_top
  ENTER_USER user_code

user_code:
  li t0, FCSR_U
  csrw CSR_FCSR, t0
  FILL_FRAME_REGS SEED_U
user_spin:
  lw s3, 0(s2)
  beqz s3, user_spin
user_spin_end:

  CHECK_FRAME_REGS SEED_U, 3
  la s4, user_top
  CHECK_REG sp, s4, 4
  csrr s4, CSR_FCSR
  SCHECK s4, FCSR_U, 5
  ecall

  // Entry from U: x2 from mscratch, mscratch the user's x2
  .balign 8
handler:
  CHECK_FRAME_REGS SEED_U, 10
  li s4, M_TOP - FRAME_BYTES
  CHECK_REG sp, s4, 11
  csrr s4, mscratch
  la s5, user_top
  CHECK_REG s4, s5, 12
  CHECK_FRAME_MEPC sp, 13
  lw t0, FR_MEPC(sp)
  la t1, user_spin
  bltu t0, t1, 1f
  la t1, user_spin_end
  bltu t0, t1, 2f
1:
  TEST_FAIL 14
2:
  CHECK_WORD sp, FR_STATUS, STATUS_WORD(1, PRIV_U, 0, 0, 0, 0, 1, PRIV_U), 15
  CHECK_FRAME_WORDS sp, SEED_U, 16
  CHECK_WORD sp, FR_FCSR, FCSR_U, 17
  csrr t0, mstatus
  li t1, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE | AMS_MSTATUS_MIE
  and t0, t0, t1
  SCHECK t0, AMS_MSTATUS_MPIE, 18
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN | MSTACK_FRAME, 19

  FILL_FRAME_REGS 0xBAD00000
  csrwi CSR_FCSR, 0
  li t0, 1
  sw t0, 0(s2)
  mret

  // ecall from U after the return
  .balign 4
ecall_handler:
  csrr t0, mcause
  SCHECK t0, 8, 30
  csrr t0, mscratch
  SCHECK t0, M_TOP, 31
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN, 32
  csrr t0, MIRQLEVEL
  SCHECK t0, 0, 33
  TEST_PASS

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  .section .data
  .balign 16
user_stack:
  .space 256
user_top:

  IRQ_LOG 2
