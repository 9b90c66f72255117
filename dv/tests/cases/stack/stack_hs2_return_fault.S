// A stacked return into a region that U-mode may not execute. Entries from
// U point the frame's mepc at code that a PMP entry denies to U, directly
// and through a jump that the BTIC learned in M-mode. The return stream is
// checked with the frame's MPP, so the fetch faults in U after the mret
// commits, with x2 and mscratch already exchanged back.
// tb-args: +irq=800:1:1,801:1:0,1300:1:1,1301:1:0
#include "stack.h"
#include "../pmp/pmp.h"

#define M_TOP 0x80107FF0
#define LOG_PHASE 0

  TEST_BEGIN
  IRQ_INIT vectors
  la t0, fault_handler
  csrw mtvec, t0
  csrsi MIRQTRIG0, 2
  li t0, 0x50
  csrw MIRQPRIO0, t0
  csrsi MIRQEN0, 2

  // The jump into the denied code runs twice in M-mode, so the BTIC holds it
  call trampoline
  call trampoline

  PMP_ADDR_AT 0, denied_code, 1
  PMP_CFG 0, PMP_NAPOT
  PMP_USER_MAP
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN
  li t0, M_TOP
  CHECK_REG sp, t0, 2
  csrw mscratch, sp
  la sp, user_top
  ENTER_USER user_spin

user_spin:
  lw s3, LOG_PHASE(s2)
  j user_spin

  .balign 8
trampoline:
  j denied_code

  // U may not execute these 16 bytes
  .balign 16
denied_code:
  ret
  .balign 16

  // Entry from U: point the return at the denied code, at first directly
  // and then through the trampoline
  .balign 8
handler:
  li t0, M_TOP - FRAME_BYTES
  CHECK_REG sp, t0, 10
  CHECK_WORD sp, FR_STATUS, STATUS_WORD(0, PRIV_U, 0, 0, 0, 0, 1, PRIV_U), 11
  lw t0, LOG_PHASE(s2)
  la t1, denied_code
  beqz t0, 1f
  la t1, trampoline
1:
  sw t1, FR_MEPC(sp)
  addi t0, t0, 1
  sw t0, LOG_PHASE(s2)
  mret

  // Fetch fault in U at the denied code, after the exchange
  .balign 4
fault_handler:
  csrrw sp, mscratch, sp
  li t0, M_TOP
  CHECK_REG sp, t0, 20
  csrr t0, mscratch
  la t1, user_top
  CHECK_REG t0, t1, 21
  csrr t0, mcause
  SCHECK t0, MCAUSE_FETCH_FAULT, 22
  la t1, denied_code
  csrr t0, mtval
  CHECK_REG t0, t1, 23
  csrr t0, mepc
  CHECK_REG t0, t1, 24
  csrr t0, mstatus
  li t1, AMS_MSTATUS_MPP
  and t0, t0, t1
  SCHECK t0, 0, 25
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN, 26
  csrr t0, MIRQLEVEL
  SCHECK t0, 0, 27

  lw t0, LOG_PHASE(s2)
  li t1, 2
  bne t0, t1, 2f
  TEST_PASS
2:
  la t0, user_spin
  csrw mepc, t0
  csrrw sp, mscratch, sp
  mret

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
