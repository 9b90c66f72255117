// A context switch on the frame: every pulse of source 1 enters a handler
// that keeps the interrupted task's x2 and callee-saved registers in its
// control block and loads the other task's, so the stacked mret reads the
// other task's frame. Task B starts from a frame that task A built by hand,
// and each task checks its registers, fcsr and x2 when it runs again.
// tb-args: +irq=600:1:1,601:1:0,900:1:1,901:1:0,1200:1:1,1201:1:0,1500:1:1,1501:1:0
#include "stack.h"

#define SEED_A 0x0A000000
#define SEED_B 0x0B000000
#define SEED_B2 0x0B800000
#define FCSR_A 0x25
#define FCSR_B 0x42
#define FCSR_B2 0x83

// Control block: x2, then s0 to s11
#define TCB_BYTES 64
#define TCB_SP 0
#define TCB_S(n) (4 + 4 * (n))

.macro STORE_SAVED base
  sw sp, TCB_SP(\base)
  sw s0, TCB_S(0)(\base)
  sw s1, TCB_S(1)(\base)
  sw s2, TCB_S(2)(\base)
  sw s3, TCB_S(3)(\base)
  sw s4, TCB_S(4)(\base)
  sw s5, TCB_S(5)(\base)
  sw s6, TCB_S(6)(\base)
  sw s7, TCB_S(7)(\base)
  sw s8, TCB_S(8)(\base)
  sw s9, TCB_S(9)(\base)
  sw s10, TCB_S(10)(\base)
  sw s11, TCB_S(11)(\base)
.endm

.macro LOAD_SAVED base
  lw sp, TCB_SP(\base)
  lw s0, TCB_S(0)(\base)
  lw s1, TCB_S(1)(\base)
  lw s2, TCB_S(2)(\base)
  lw s3, TCB_S(3)(\base)
  lw s4, TCB_S(4)(\base)
  lw s5, TCB_S(5)(\base)
  lw s6, TCB_S(6)(\base)
  lw s7, TCB_S(7)(\base)
  lw s8, TCB_S(8)(\base)
  lw s9, TCB_S(9)(\base)
  lw s10, TCB_S(10)(\base)
  lw s11, TCB_S(11)(\base)
.endm

.macro STORE_PATTERN base, offset, seed, n
  li t1, PATTERN(\seed, \n)
  sw t1, \offset(\base)
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  csrsi MIRQTRIG0, 2
  li t0, 0x40
  csrw MIRQPRIO0, t0
  csrsi MIRQEN0, 2
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN

  // Task B's first frame, below the top of its stack
  la t0, task_b_top - FRAME_BYTES
  la t1, task_b
  sw t1, FR_MEPC(t0)
  li t1, STATUS_WORD(1, PRIV_M, 0, 0, 0, 0, 0, PRIV_M)
  sw t1, FR_STATUS(t0)
  STORE_PATTERN t0, FR_RA, SEED_B, 1
  STORE_PATTERN t0, FR_T0, SEED_B, 5
  STORE_PATTERN t0, FR_T1, SEED_B, 6
  STORE_PATTERN t0, FR_T2, SEED_B, 7
  STORE_PATTERN t0, FR_A0, SEED_B, 10
  STORE_PATTERN t0, FR_A1, SEED_B, 11
  STORE_PATTERN t0, FR_A2, SEED_B, 12
  STORE_PATTERN t0, FR_A3, SEED_B, 13
  STORE_PATTERN t0, FR_A4, SEED_B, 14
  STORE_PATTERN t0, FR_A5, SEED_B, 15
  STORE_PATTERN t0, FR_A6, SEED_B, 16
  STORE_PATTERN t0, FR_A7, SEED_B, 17
  STORE_PATTERN t0, FR_T3, SEED_B, 28
  STORE_PATTERN t0, FR_T4, SEED_B, 29
  STORE_PATTERN t0, FR_T5, SEED_B, 30
  STORE_PATTERN t0, FR_T6, SEED_B, 31
  li t1, FCSR_B
  sw t1, FR_FCSR(t0)
  sw zero, FR_ZERO(t0)

  // Task B's control block: x2 at its frame, s registers of its own
  la t2, tcbs + TCB_BYTES
  sw t0, TCB_SP(t2)
  STORE_PATTERN t2, TCB_S(0), SEED_B, 8
  STORE_PATTERN t2, TCB_S(1), SEED_B, 9
  STORE_PATTERN t2, TCB_S(2), SEED_B, 18
  STORE_PATTERN t2, TCB_S(3), SEED_B, 19
  STORE_PATTERN t2, TCB_S(4), SEED_B, 20
  STORE_PATTERN t2, TCB_S(5), SEED_B, 21
  STORE_PATTERN t2, TCB_S(6), SEED_B, 22
  STORE_PATTERN t2, TCB_S(7), SEED_B, 23
  STORE_PATTERN t2, TCB_S(8), SEED_B, 24
  STORE_PATTERN t2, TCB_S(9), SEED_B, 25
  STORE_PATTERN t2, TCB_S(10), SEED_B, 26
  STORE_PATTERN t2, TCB_S(11), SEED_B, 27

  // Task A runs until B has run twice
  li t0, FCSR_A
  csrw CSR_FCSR, t0
  mv s1, sp
  la s3, done_b
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_A
task_a:
  lw s4, 0(s3)
  beqz s4, task_a

  CHECK_FRAME_REGS SEED_A, 2
  CHECK_REG sp, s1, 3
  csrr s4, CSR_FCSR
  SCHECK s4, FCSR_A, 4
  la s5, switches
  lw s4, 0(s5)
  SCHECK s4, 4, 5
  csrr s4, MSTACK
  SCHECK s4, MSTACK_EN, 6
  csrr s4, MIRQLEVEL
  SCHECK s4, 0, 7
  TEST_PASS

  // Task B: first run from the hand-built frame, second from its own
task_b:
  li s10, PATTERN(SEED_B, 27)
  beq s11, s10, 1f
  TEST_FAIL 22
1:
  SCHECK s0, PATTERN(SEED_B, 8), 22
  CHECK_FRAME_REGS SEED_B, 20
  la s11, task_b_top
  beq sp, s11, 5f
  TEST_FAIL 21
5:
  csrr s0, CSR_FCSR
  SCHECK s0, FCSR_B, 23
  csrr s0, MSTACK
  SCHECK s0, MSTACK_EN, 24
  csrr s0, mstatus
  andi s0, s0, AMS_MSTATUS_MIE
  SCHECK s0, AMS_MSTATUS_MIE, 25
  csrr s0, MIRQLEVEL
  SCHECK s0, 0, 26

  li s0, FCSR_B2
  csrw CSR_FCSR, s0
  li s0, PATTERN(SEED_B, 8)
  la s1, switches
  li s4, 3
  FILL_FRAME_REGS SEED_B2
2:
  lw s5, 0(s1)
  bne s5, s4, 2b

  CHECK_FRAME_REGS SEED_B2, 27
  la s11, task_b_top
  beq sp, s11, 3f
  TEST_FAIL 28
3:
  csrr s5, CSR_FCSR
  SCHECK s5, FCSR_B2, 29
  la s5, done_b
  li s6, 1
  sw s6, 0(s5)
4:
  j 4b

  // Switch: keep the interrupted task's x2 and s registers, take the other's
  .balign 8
handler:
  la t0, current
  lw t1, 0(t0)
  la t2, tcbs
  slli t3, t1, 6
  add t3, t2, t3
  STORE_SAVED t3
  xori t1, t1, 1
  sw t1, 0(t0)
  slli t3, t1, 6
  add t3, t2, t3
  LOAD_SAVED t3
  la t0, switches
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  .section .data
  .balign 8
current:
  .word 0
switches:
  .word 0
done_b:
  .word 0
  .balign 8
tcbs:
  .space 2 * TCB_BYTES
  .balign 16
task_b_stack:
  .space 256
task_b_top:

  IRQ_LOG 2
