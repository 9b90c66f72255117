// A new interrupt arriving as a stacked mret chains. A (source 1, priority
// 6) returns with B (source 2, priority 3) waiting, so its mret chains in
// its first cycle. D (source 3, priority 4) arrives one cycle later at each
// step: while it is early enough to be seen in the chain cycle, the chain
// goes to D and D's mret chains to B; later, the chain goes to B and D
// follows. The thread checks that the first handler switches from D to B
// exactly once, and that each step runs both.
// tb-args: +irq=600:1:1,601:1:0,606:2:1,607:2:0,608:3:1,609:3:0,800:1:1,801:1:0,806:2:1,807:2:0,809:3:1,810:3:0,1000:1:1,1001:1:0,1006:2:1,1007:2:0,1010:3:1,1011:3:0,1200:1:1,1201:1:0,1206:2:1,1207:2:0,1211:3:1,1212:3:0,1400:1:1,1401:1:0,1406:2:1,1407:2:0,1412:3:1,1413:3:0,1600:1:1,1601:1:0,1606:2:1,1607:2:0,1613:3:1,1614:3:0,1800:1:1,1801:1:0,1806:2:1,1807:2:0,1814:3:1,1815:3:0,2000:1:1,2001:1:0,2006:2:1,2007:2:0,2015:3:1,2016:3:0,2200:1:1,2201:1:0,2206:2:1,2207:2:0,2216:3:1,2217:3:0,2400:1:1,2401:1:0,2406:2:1,2407:2:0,2417:3:1,2418:3:0,2600:1:1,2601:1:0,2606:2:1,2607:2:0,2618:3:1,2619:3:0,2800:1:1,2801:1:0,2806:2:1,2807:2:0,2819:3:1,2820:3:0,3000:1:1,3001:1:0,3006:2:1,3007:2:0,3020:3:1,3021:3:0,3200:1:1,3201:1:0,3206:2:1,3207:2:0,3221:3:1,3222:3:0,3400:1:1,3401:1:0,3406:2:1,3407:2:0,3422:3:1,3423:3:0,3600:1:1,3601:1:0,3606:2:1,3607:2:0,3623:3:1,3624:3:0,3800:1:1,3801:1:0,3806:2:1,3807:2:0,3824:3:1,3825:3:0,4000:1:1,4001:1:0,4006:2:1,4007:2:0,4025:3:1,4026:3:0,4200:1:1,4201:1:0,4206:2:1,4207:2:0,4226:3:1,4227:3:0,4400:1:1,4401:1:0,4406:2:1,4407:2:0,4427:3:1,4428:3:0,4600:1:1,4601:1:0,4606:2:1,4607:2:0,4628:3:1,4629:3:0,4800:1:1,4801:1:0,4806:2:1,4807:2:0,4829:3:1,4830:3:0,5000:1:1,5001:1:0,5006:2:1,5007:2:0,5030:3:1,5031:3:0,5200:1:1,5201:1:0,5206:2:1,5207:2:0,5231:3:1,5232:3:0,5400:1:1,5401:1:0,5406:2:1,5407:2:0,5432:3:1,5433:3:0,5600:1:1,5601:1:0,5606:2:1,5607:2:0,5633:3:1,5634:3:0,5800:1:1,5801:1:0,5806:2:1,5807:2:0,5834:3:1,5835:3:0,6000:1:1,6001:1:0,6006:2:1,6007:2:0,6035:3:1,6036:3:0,6200:1:1,6201:1:0,6206:2:1,6207:2:0,6236:3:1,6237:3:0,6400:1:1,6401:1:0,6406:2:1,6407:2:0,6437:3:1,6438:3:0
#include "stack.h"

#define SEED_T 0x0F000000
#define STEPS 30
#define ID_B 2
#define ID_D 3

#define LOG_COUNT 0
#define LOG_ID 4

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 0xe
  csrw MIRQTRIG0, t0
  li t0, 0x4360
  csrw MIRQPRIO0, t0
  li t0, 0xe
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN
  mv s1, sp
  li s4, 2 * STEPS
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
1:
  lw s3, LOG_COUNT(s2)
  bne s3, s4, 1b

  CHECK_FRAME_REGS SEED_T, 2
  CHECK_REG sp, s1, 3
  csrr s3, MSTACK
  SCHECK s3, MSTACK_EN, 4
  csrr s3, MIRQLEVEL
  SCHECK s3, 0, 5

  // Pairs (D, B) first, then (B, D), with one switch between them
  addi s5, s2, LOG_ID
  li s6, STEPS
  li s7, ID_D
  li s8, 0
2:
  lw s9, 0(s5)
  lw s10, 4(s5)
  beq s9, s10, 3f
  add s11, s9, s10
  addi s11, s11, -(ID_B + ID_D)
  bnez s11, 3f
  li s11, ID_B
  bne s9, s11, 5f
  li s11, ID_D
  bne s7, s11, 5f
  li s7, ID_B
  addi s8, s8, 1
5:
  bne s9, s7, 3f
  addi s5, s5, 8
  addi s6, s6, -1
  bnez s6, 2b
  SCHECK s8, 1, 6
  lw s9, LOG_ID(s2)
  SCHECK s9, ID_D, 7
  TEST_PASS
3:
  TEST_FAIL 8

  // A: B must already wait, so the mret chains in its first cycle
  .balign 8
handler_a:
  csrr t0, MIRQPEND0
  andi t0, t0, 4
  bnez t0, 6f
  TEST_FAIL 20
6:
  mret

  .balign 8
handler_b:
  li t2, ID_B
  j log_entry

  .balign 8
handler_d:
  li t2, ID_D

  // Both run on A's frame, with A's x2
log_entry:
  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, 21
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN | MSTACK_FRAME, 22
  lw t0, LOG_COUNT(s2)
  slli t1, t0, 2
  add t1, t1, s2
  sw t2, LOG_ID(t1)
  addi t0, t0, 1
  sw t0, LOG_COUNT(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b, handler_d

  IRQ_LOG (1 + 2 * STEPS)
