// Slot mode with stacked entries at every slot phase: the steps are 513
// cycles apart, one more than a multiple of the slot period. A (source 1,
// priority 4) enters with B (source 2, priority 8) already waiting, and
// A's first instruction sets MIE, so B preempts as early as the frame check
// allows. B inverts the frame registers and fcsr and returns, and C (source
// 3, priority 6) arrives one cycle later at each step, around B's reads, so
// that B's mret chains into C during the reads at several steps. C counts
// the doublewords restored before its chain, as in the mret sweep.
// tb-args: +slot_phase=random +irq=600:1:1,601:1:0,603:2:1,604:2:0,664:3:1,665:3:0,1113:1:1,1114:1:0,1116:2:1,1117:2:0,1178:3:1,1179:3:0,1626:1:1,1627:1:0,1629:2:1,1630:2:0,1692:3:1,1693:3:0,2139:1:1,2140:1:0,2142:2:1,2143:2:0,2206:3:1,2207:3:0,2652:1:1,2653:1:0,2655:2:1,2656:2:0,2720:3:1,2721:3:0,3165:1:1,3166:1:0,3168:2:1,3169:2:0,3234:3:1,3235:3:0,3678:1:1,3679:1:0,3681:2:1,3682:2:0,3748:3:1,3749:3:0,4191:1:1,4192:1:0,4194:2:1,4195:2:0,4262:3:1,4263:3:0,4704:1:1,4705:1:0,4707:2:1,4708:2:0,4776:3:1,4777:3:0,5217:1:1,5218:1:0,5220:2:1,5221:2:0,5290:3:1,5291:3:0,5730:1:1,5731:1:0,5733:2:1,5734:2:0,5804:3:1,5805:3:0,6243:1:1,6244:1:0,6246:2:1,6247:2:0,6318:3:1,6319:3:0,6756:1:1,6757:1:0,6759:2:1,6760:2:0,6832:3:1,6833:3:0,7269:1:1,7270:1:0,7272:2:1,7273:2:0,7346:3:1,7347:3:0,7782:1:1,7783:1:0,7785:2:1,7786:2:0,7860:3:1,7861:3:0,8295:1:1,8296:1:0,8298:2:1,8299:2:0,8374:3:1,8375:3:0
// tb-seeds: 1 2 3 4
#include "stack.h"

#define SEED_T 0x02000000
#define FCSR_T 0x21
#define FCSR_B 0x9C
#define STEPS 16
#define RETURNED 9
#define MIN_READ_CHAINS 4

#define LOG_COUNT 0
#define LOG_FLAG 4
#define LOG_CODE 8
#define COPY -72

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 0xe
  csrw MIRQTRIG0, t0
  li t0, 0x6840
  csrw MIRQPRIO0, t0
  li t0, 0xe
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
1:
  lw s3, LOG_COUNT(s2)
  bne s3, s4, 1b

  CHECK_FRAME_REGS SEED_T, 2
  CHECK_REG sp, s1, 3
  csrr s3, CSR_FCSR
  SCHECK s3, FCSR_T, 4
  csrr s3, MSTACK
  SCHECK s3, MSTACK_EN, 5
  csrr s3, MIRQLEVEL
  SCHECK s3, 0, 6

  // Every code is a chain or the return, and enough chains fell inside
  // the reads
  addi s5, s2, LOG_CODE
  li s6, 0
  li s7, 0
2:
  lw s8, 0(s5)
  li s9, RETURNED
  bgtu s8, s9, 3f
  beqz s8, 4f
  beq s8, s9, 4f
  addi s7, s7, 1
4:
  addi s5, s5, 4
  addi s6, s6, 1
  bne s6, s4, 2b
  li s9, MIN_READ_CHAINS
  bltu s7, s9, 3f
  TEST_PASS
3:
  TEST_FAIL 7

  // A: MIE first, then wait for C's flag in a register the frame leaves out
  .balign 8
handler_a:
  csrsi mstatus, AMS_MSTATUS_MIE
a_wait:
  lw s10, LOG_FLAG(s2)
  beqz s10, a_wait
a_wait_end:
  sw zero, LOG_FLAG(s2)
  mret

  // B: preempts A, checks its frame, inverts and returns
  .balign 8
handler_b:
  addi t0, s1, -2 * FRAME_BYTES
  CHECK_REG sp, t0, 20
  lw t0, FR_MEPC(sp)
  la t1, handler_a
  bltu t0, t1, 5f
  la t1, a_wait_end
  bleu t0, t1, 6f
5:
  TEST_FAIL 21
6:
  CHECK_WORD sp, FR_STATUS, STATUS_WORD(1, PRIV_M, 4, 0, 1, 0, 1, PRIV_M), 22
  csrr t0, MIRQLEVEL
  SCHECK t0, 0x48, 23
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

  // C: on B's frame, whether chained in the reads or entered after return
  .balign 8
handler_c:
  sw ra, COPY + 0(sp)
  sw t0, COPY + 4(sp)
  sw t1, COPY + 8(sp)
  sw t2, COPY + 12(sp)
  sw a0, COPY + 16(sp)
  sw a1, COPY + 20(sp)
  sw a2, COPY + 24(sp)
  sw a3, COPY + 28(sp)
  sw a4, COPY + 32(sp)
  sw a5, COPY + 36(sp)
  sw a6, COPY + 40(sp)
  sw a7, COPY + 44(sp)
  sw t3, COPY + 48(sp)
  sw t4, COPY + 52(sp)
  sw t5, COPY + 56(sp)
  sw t6, COPY + 60(sp)
  csrr t0, CSR_FCSR
  sw t0, COPY + 64(sp)
  addi t0, s1, -2 * FRAME_BYTES
  CHECK_REG sp, t0, 30
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN | MSTACK_FRAME, 31

  addi t0, sp, COPY
  la t1, thread_values
  li t2, 8
  li a0, 0
  li a1, 0
7:
  lw a2, 0(t0)
  lw a3, 4(t0)
  lw a4, 0(t1)
  lw a5, 4(t1)
  bne a2, a4, 8f
  bne a3, a5, 9f
  bnez a1, 9f
  addi a0, a0, 1
  j 10f
8:
  xori a4, a4, -1
  xori a5, a5, -1
  bne a2, a4, 9f
  bne a3, a5, 9f
  li a1, 1
10:
  addi t0, t0, 8
  addi t1, t1, 8
  addi t2, t2, -1
  bnez t2, 7b

  lw a2, COPY + 64(sp)
  li a3, FCSR_B
  beq a2, a3, 11f
  li a3, FCSR_T
  bne a2, a3, 9f
  li a3, 8
  bne a0, a3, 9f
  li a0, RETURNED
11:
  lw t0, LOG_COUNT(s2)
  slli t1, t0, 2
  add t1, t1, s2
  sw a0, LOG_CODE(t1)
  addi t0, t0, 1
  sw t0, LOG_COUNT(s2)
  li t0, 1
  sw t0, LOG_FLAG(s2)
  mret
9:
  TEST_FAIL 32

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b, handler_c

  .balign 8
thread_values:
  .word PATTERN(SEED_T, 1), PATTERN(SEED_T, 5), PATTERN(SEED_T, 6), PATTERN(SEED_T, 7)
  .word PATTERN(SEED_T, 10), PATTERN(SEED_T, 11), PATTERN(SEED_T, 12), PATTERN(SEED_T, 13)
  .word PATTERN(SEED_T, 14), PATTERN(SEED_T, 15), PATTERN(SEED_T, 16), PATTERN(SEED_T, 17)
  .word PATTERN(SEED_T, 28), PATTERN(SEED_T, 29), PATTERN(SEED_T, 30), PATTERN(SEED_T, 31)

  IRQ_LOG (2 + STEPS)
