// Two owed slots, and a slot due while owed ones are taken, in slot mode
// tb-args: +slot_phase=random +irq=600:1:1,601:1:0,623:2:1,624:2:0,1017:1:1,1018:1:0,1040:2:1,1041:2:0,1434:1:1,1435:1:0,1457:2:1,1458:2:0,1851:1:1,1852:1:0,1874:2:1,1875:2:0,2268:1:1,2269:1:0,2291:2:1,2292:2:0,2685:1:1,2686:1:0,2708:2:1,2709:2:0,3102:1:1,3103:1:0,3125:2:1,3126:2:0,3519:1:1,3520:1:0,3542:2:1,3543:2:0,3936:1:1,3937:1:0,3959:2:1,3960:2:0,4353:1:1,4354:1:0,4376:2:1,4377:2:0,4770:1:1,4771:1:0,4793:2:1,4794:2:0,5187:1:1,5188:1:0,5210:2:1,5211:2:0,5604:1:1,5605:1:0,5627:2:1,5628:2:0,6021:1:1,6022:1:0,6044:2:1,6045:2:0,6438:1:1,6439:1:0,6461:2:1,6462:2:0,6855:1:1,6856:1:0,6878:2:1,6879:2:0
// tb-seeds: 1 2 3 4
#include "stack.h"

// A step every 417 cycles, one more than a multiple of the slot period, so
// the slot phase moves on by one a step and every seed meets all 16. B rises
// 23 cycles after A. A's reads then chain in m+11 when they start in w+12,
// and in m+10 when a slot before them pushes them to w+13. The first case
// owes two slots at three phases, and at a fourth a slot falls due while the
// owed one is taken.

#define SEED_T 0x03000000
#define FCSR_T 0x21
#define FCSR_A 0x1F
#define FCSR_B 0x9C
#define STEPS 16

// What B finds of the partial restore
#define CODE_EARLY 1
#define CODE_LATE 2
#define CODE_RETURNED 3

// The reads start in w+12 at the four phases without a slot in w to w+11
#define EARLY_CHAINS 12
#define LATE_CHAINS 4

#define LOG_COUNT 0
#define LOG_CODE 4

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 0x6
  csrw MIRQTRIG0, t0
  li t0, 0x840
  csrw MIRQPRIO0, t0
  li t0, 0x6
  csrw MIRQEN0, t0
  li t0, 1
  csrw CSR_MTCMARB, t0
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN
  li t0, FCSR_T
  csrw CSR_FCSR, t0
  mv s1, sp
  li s4, STEPS
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
thread_wait:
  lw s3, LOG_COUNT(s2)
  bne s3, s4, thread_wait
thread_wait_end:

  CHECK_FRAME_REGS SEED_T, 2
  CHECK_REG sp, s1, 3
  csrr s3, CSR_FCSR
  SCHECK s3, FCSR_T, 4
  csrr s3, MSTACK
  SCHECK s3, MSTACK_EN, 5
  csrr s3, MIRQLEVEL
  SCHECK s3, 0, 6

  // Count the codes B logged
  addi s5, s2, LOG_CODE
  li s6, 0
  li s7, 0
  li s8, 0
1:
  lw s9, 0(s5)
  li s10, CODE_LATE
  beq s9, s10, 2f
  li s10, CODE_EARLY
  bne s9, s10, 3f
  addi s7, s7, 1
  j 4f
2:
  addi s8, s8, 1
4:
  addi s5, s5, 4
  addi s6, s6, 1
  bne s6, s4, 1b
  SCHECK s7, EARLY_CHAINS, 7
  SCHECK s8, LATE_CHAINS, 8
  TEST_PASS
3:
  TEST_FAIL 9

  // A: the CSR write marks DW8 and DW9, and its mret reaches WB in w+12
  // unless a slot in w to w+11 moves it on
  .balign 8
handler_a:
  csrrwi t5, CSR_FCSR, FCSR_A
  mret

  // B: chained from A's reads, checks the frame, inverts and returns
  .balign 8
handler_b:
  SCHECK ra, PATTERN(SEED_T, 1), 20
  SCHECK t0, PATTERN(SEED_T, 5), 20
  SCHECK t1, PATTERN(SEED_T, 6), 20
  SCHECK t2, PATTERN(SEED_T, 7), 20
  SCHECK a0, PATTERN(SEED_T, 10), 20
  SCHECK a1, PATTERN(SEED_T, 11), 20
  SCHECK a2, PATTERN(SEED_T, 12), 20
  SCHECK a3, PATTERN(SEED_T, 13), 20
  SCHECK a4, PATTERN(SEED_T, 14), 20
  SCHECK a5, PATTERN(SEED_T, 15), 20
  SCHECK a6, PATTERN(SEED_T, 16), 20
  SCHECK a7, PATTERN(SEED_T, 17), 20
  SCHECK t3, PATTERN(SEED_T, 28), 20
  SCHECK t4, PATTERN(SEED_T, 29), 20
  SCHECK t6, PATTERN(SEED_T, 31), 20

  // t5 tells whether DW8 was restored, fcsr whether the mret committed
  li s5, CODE_LATE
  li s11, PATTERN(SEED_T, 30)
  beq t5, s11, 5f
  li s5, CODE_EARLY
  li s11, FCSR_T
  beq t5, s11, 5f
  TEST_FAIL 21
5:
  csrr s6, CSR_FCSR
  li s11, FCSR_A
  beq s6, s11, 6f
  li s11, FCSR_T
  bne s6, s11, 7f
  li s11, CODE_LATE
  bne s5, s11, 7f
  li s5, CODE_RETURNED
  j 6f
7:
  TEST_FAIL 22
6:

  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, 23
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN | MSTACK_FRAME, 24
  csrr t0, MIRQLEVEL
  SCHECK t0, 0x08, 25
  csrr t0, MIRQID
  SCHECK t0, 2, 26
  CHECK_FRAME_MEPC sp, 27
  lw t0, FR_MEPC(sp)
  la t1, thread_wait
  bltu t0, t1, 8f
  la t1, thread_wait_end
  bleu t0, t1, 9f
8:
  TEST_FAIL 28
9:
  CHECK_WORD sp, FR_STATUS, STATUS_WORD(1, PRIV_M, 0, 0, 0, 0, 0, PRIV_M), 29
  CHECK_FRAME_WORDS sp, SEED_T, 30
  CHECK_WORD sp, FR_FCSR, FCSR_T, 31

  lw t0, LOG_COUNT(s2)
  slli t1, t0, 2
  add t1, t1, s2
  sw s5, LOG_CODE(t1)
  addi t0, t0, 1
  sw t0, LOG_COUNT(s2)

  // Clobber the frame's registers and fcsr, which B's mret must restore
  li t0, FCSR_B
  csrw CSR_FCSR, t0
  li t0, PATTERN(SEED_T, 5)
  li t1, PATTERN(SEED_T, 6)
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
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b

  IRQ_LOG (1 + STEPS)
