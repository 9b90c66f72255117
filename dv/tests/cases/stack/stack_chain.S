// Tail chains and stacking. A's stacked mret finds B waiting and chains
// without reading: B runs on A's frame, with A's registers, and its own
// mret restores the thread. With the enable set, an ecall handler's mret
// (FRAME clear) never chains: it returns, and C enters with a new frame.
// With the enable clear, D's plain mret chains into E as today and the
// chain leaves FRAME and PFRAME alone.
// tb-args: +irq=600:1:1,601:1:0,620:2:1,621:2:0,1400:3:1,1401:3:0,1800:4:1,1801:4:0,1820:5:1,1821:5:0
#include "stack.h"

// Sources 1 (A) 5, 2 (B) 3, 3 (C) 4, 4 (D) 5 and 5 (E) 3
#define SEED_T 0x0D000000
#define SEED_A 0x0A000000
#define ECALL_AT 1200

#define LOG_DONE_B 0
#define LOG_SP_A 4
#define LOG_DONE_C 8
#define LOG_DONE_E 12

  TEST_BEGIN
  IRQ_INIT vectors
  la t0, ecall_handler
  csrw mtvec, t0
  li t0, 0x3e
  csrw MIRQTRIG0, t0
  li t0, 0x354350
  csrw MIRQPRIO0, t0
  li t0, 0x3e
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN
  mv s1, sp
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T

  // A, then B chained on A's frame
1:
  lw s3, LOG_DONE_B(s2)
  beqz s3, 1b
  CHECK_FRAME_REGS SEED_T, 2
  CHECK_REG sp, s1, 3
  csrr s3, MSTACK
  SCHECK s3, MSTACK_EN, 4
  csrr s3, MIRQLEVEL
  SCHECK s3, 0, 5

  // ecall with C arriving in its handler
2:
  csrr s3, mcycle
  li s4, ECALL_AT
  bltu s3, s4, 2b
  ecall
after_ecall:
  .rept 8
  nop
  .endr
after_ecall_end:
3:
  lw s3, LOG_DONE_C(s2)
  beqz s3, 3b
  CHECK_FRAME_REGS SEED_T, 6
  CHECK_REG sp, s1, 7
  csrr s3, MSTACK
  SCHECK s3, MSTACK_EN, 8

  // Enable clear, FRAME set by hand: D's entry moves it to PFRAME, the chain
  // into E keeps both, and E's plain mret copies PFRAME back
  csrwi MSTACK, MSTACK_FRAME
4:
  lw s3, LOG_DONE_E(s2)
  beqz s3, 4b
  CHECK_FRAME_REGS SEED_T, 9
  CHECK_REG sp, s1, 10
  csrr s3, MSTACK
  SCHECK s3, MSTACK_FRAME | MSTACK_PFRAME, 11
  csrr s3, MIRQLEVEL
  SCHECK s3, 0, 12
  TEST_PASS

  // A: clobbers the registers and returns once B waits
  .balign 8
handler_a:
  sw sp, LOG_SP_A(s2)
  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, 20
  FILL_FRAME_REGS SEED_A
5:
  csrr t0, MIRQPEND0
  andi t0, t0, 4
  beqz t0, 5b
  li t0, PATTERN(SEED_A, 5)
  mret

  // B: chained from A's stacked mret in its first cycle, so nothing of the
  // frame is read yet
  .balign 8
handler_b:
  CHECK_FRAME_REGS SEED_A, 21
  lw t0, LOG_SP_A(s2)
  CHECK_REG sp, t0, 22
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN | MSTACK_FRAME, 23
  csrr t0, MIRQLEVEL
  SCHECK t0, 0x03, 24
  csrr t0, MIRQID
  SCHECK t0, 2, 25
  csrr t0, mstatus
  li t1, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE | AMS_MSTATUS_MIE
  and t0, t0, t1
  SCHECK t0, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE, 26
  CHECK_FRAME_MEPC sp, 27
  CHECK_FRAME_WORDS sp, SEED_T, 28
  li t0, 1
  sw t0, LOG_DONE_B(s2)
  mret

  // ecall: wait for C to pend, then a plain mret that must not chain
  .balign 8
ecall_handler:
  csrr s11, mcause
  SCHECK s11, 11, 30
  csrr s11, MSTACK
  SCHECK s11, MSTACK_EN, 31
  csrr s10, mepc
  addi s10, s10, 4
  csrw mepc, s10
6:
  csrr s11, MIRQPEND0
  andi s11, s11, 8
  beqz s11, 6b
  mret

  // C: a new stacked entry right after the ecall's return
  .balign 8
handler_c:
  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, 40
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN | MSTACK_FRAME, 41
  CHECK_FRAME_MEPC sp, 42
  lw t0, FR_MEPC(sp)
  la t1, after_ecall
  bltu t0, t1, 7f
  la t1, after_ecall_end
  bleu t0, t1, 8f
7:
  TEST_FAIL 43
8:
  CHECK_WORD sp, FR_STATUS, STATUS_WORD(1, PRIV_M, 0, 0, 0, 0, 1, PRIV_U), 44
  CHECK_FRAME_WORDS sp, SEED_T, 45
  FILL_FRAME_REGS SEED_A
  li t0, 1
  sw t0, LOG_DONE_C(s2)
  mret

  // D: plain entry with the enable clear; only s10 and s11 are used
  .balign 8
handler_d:
  csrr s11, MSTACK
  SCHECK s11, MSTACK_PFRAME, 50
  CHECK_REG sp, s1, 51
9:
  csrr s11, MIRQPEND0
  andi s11, s11, 0x20
  beqz s11, 9b
  mret

  // E: chained from D's plain mret
  .balign 8
handler_e:
  csrr s11, MSTACK
  SCHECK s11, MSTACK_PFRAME, 52
  CHECK_REG sp, s1, 53
  csrr s11, MIRQID
  SCHECK s11, 5, 54
  csrr s11, MIRQLEVEL
  SCHECK s11, 0x03, 55
  li s11, 1
  sw s11, LOG_DONE_E(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b, handler_c, handler_d, handler_e

  IRQ_LOG 4
