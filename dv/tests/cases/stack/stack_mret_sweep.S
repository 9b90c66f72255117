// An interrupt in every cycle of a stacked mret's reads. Source 1 (A,
// priority 5) enters every 400 cycles and its handler inverts every frame
// register and fcsr before its mret, and source 2 (B, priority 3) arrives
// one cycle later each time, from before A's mret to after its commit. B
// finds how many doublewords the reads restored before the chain, or that
// the mret returned first, and the thread checks that the count steps
// through 0 to 8 one cycle at a time and then the return.
// tb-args: +irq=600:1:1,601:1:0,606:2:1,607:2:0,1000:1:1,1001:1:0,1007:2:1,1008:2:0,1400:1:1,1401:1:0,1408:2:1,1409:2:0,1800:1:1,1801:1:0,1809:2:1,1810:2:0,2200:1:1,2201:1:0,2210:2:1,2211:2:0,2600:1:1,2601:1:0,2611:2:1,2612:2:0,3000:1:1,3001:1:0,3012:2:1,3013:2:0,3400:1:1,3401:1:0,3413:2:1,3414:2:0,3800:1:1,3801:1:0,3814:2:1,3815:2:0,4200:1:1,4201:1:0,4215:2:1,4216:2:0,4600:1:1,4601:1:0,4616:2:1,4617:2:0,5000:1:1,5001:1:0,5017:2:1,5018:2:0,5400:1:1,5401:1:0,5418:2:1,5419:2:0,5800:1:1,5801:1:0,5819:2:1,5820:2:0,6200:1:1,6201:1:0,6220:2:1,6221:2:0,6600:1:1,6601:1:0,6621:2:1,6622:2:0,7000:1:1,7001:1:0,7022:2:1,7023:2:0,7400:1:1,7401:1:0,7423:2:1,7424:2:0,7800:1:1,7801:1:0,7824:2:1,7825:2:0,8200:1:1,8201:1:0,8225:2:1,8226:2:0,8600:1:1,8601:1:0,8626:2:1,8627:2:0,9000:1:1,9001:1:0,9027:2:1,9028:2:0,9400:1:1,9401:1:0,9428:2:1,9429:2:0,9800:1:1,9801:1:0,9829:2:1,9830:2:0,10200:1:1,10201:1:0,10230:2:1,10231:2:0,10600:1:1,10601:1:0,10631:2:1,10632:2:0,11000:1:1,11001:1:0,11032:2:1,11033:2:0,11400:1:1,11401:1:0,11433:2:1,11434:2:0,11800:1:1,11801:1:0,11834:2:1,11835:2:0,12200:1:1,12201:1:0,12235:2:1,12236:2:0,12600:1:1,12601:1:0,12636:2:1,12637:2:0,13000:1:1,13001:1:0,13037:2:1,13038:2:0,13400:1:1,13401:1:0,13438:2:1,13439:2:0,13800:1:1,13801:1:0,13839:2:1,13840:2:0,14200:1:1,14201:1:0,14240:2:1,14241:2:0,14600:1:1,14601:1:0,14641:2:1,14642:2:0,15000:1:1,15001:1:0,15042:2:1,15043:2:0,15400:1:1,15401:1:0,15443:2:1,15444:2:0,15800:1:1,15801:1:0,15844:2:1,15845:2:0,16200:1:1,16201:1:0,16245:2:1,16246:2:0
#include "stack.h"

#define SEED_T 0x0E000000
#define FCSR_T 0x65
#define FCSR_A 0x1A
#define STEPS 40
#define RETURNED 9

// Log: count, then one code a step
#define LOG_COUNT 0
#define LOG_CODE 4

// Register copies below B's frame, in doubleword order
#define COPY -72

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x350
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0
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

  // Codes never fall, rise by at most one, and only 0 and the return repeat
  addi s5, s2, LOG_CODE
  li s6, 0
  li s7, 0
  li s8, 0
2:
  lw s9, 0(s5)
  blt s9, s6, 3f
  sub s10, s9, s6
  li s11, 1
  bgt s10, s11, 3f
  bnez s10, 10f
  beqz s9, 4f
  li s11, RETURNED
  beq s9, s11, 4f
  j 3f
10:
  addi s8, s8, 1
4:
  mv s6, s9
  addi s5, s5, 4
  addi s7, s7, 1
  bne s7, s4, 2b
  lw s9, LOG_CODE(s2)
  SCHECK s9, 0, 6
  SCHECK s6, RETURNED, 7
  SCHECK s8, RETURNED, 8
  TEST_PASS
3:
  TEST_FAIL 9

  // A: invert what the return restores
  .balign 8
handler_a:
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
  csrwi CSR_FCSR, FCSR_A
  mret

  // B: copy the registers first, then count the restored doublewords
  .balign 8
handler_b:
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

  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, 20
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN | MSTACK_FRAME, 21

  // Each doubleword is whole: restored, or still as A left it, and none
  // is restored after one that is not
  addi t0, sp, COPY
  la t1, thread_values
  li t2, 8
  li a0, 0
  li a1, 0
5:
  lw a2, 0(t0)
  lw a3, 4(t0)
  lw a4, 0(t1)
  lw a5, 4(t1)
  bne a2, a4, 6f
  bne a3, a5, 7f
  bnez a1, 7f
  addi a0, a0, 1
  j 8f
6:
  xori a4, a4, -1
  xori a5, a5, -1
  bne a2, a4, 7f
  bne a3, a5, 7f
  li a1, 1
8:
  addi t0, t0, 8
  addi t1, t1, 8
  addi t2, t2, -1
  bnez t2, 5b

  // fcsr comes back only at the commit, after every doubleword
  lw a2, COPY + 64(sp)
  li a3, FCSR_A
  beq a2, a3, 9f
  li a3, FCSR_T
  bne a2, a3, 7f
  li a3, 8
  bne a0, a3, 7f
  li a0, RETURNED
9:
  lw t0, LOG_COUNT(s2)
  slli t1, t0, 2
  add t1, t1, s2
  sw a0, LOG_CODE(t1)
  addi t0, t0, 1
  sw t0, LOG_COUNT(s2)
  mret
7:
  TEST_FAIL 22

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b

  .balign 8
thread_values:
  .word PATTERN(SEED_T, 1), PATTERN(SEED_T, 5), PATTERN(SEED_T, 6), PATTERN(SEED_T, 7)
  .word PATTERN(SEED_T, 10), PATTERN(SEED_T, 11), PATTERN(SEED_T, 12), PATTERN(SEED_T, 13)
  .word PATTERN(SEED_T, 14), PATTERN(SEED_T, 15), PATTERN(SEED_T, 16), PATTERN(SEED_T, 17)
  .word PATTERN(SEED_T, 28), PATTERN(SEED_T, 29), PATTERN(SEED_T, 30), PATTERN(SEED_T, 31)

  IRQ_LOG (1 + STEPS)
