// Peripheral loads and stores in slot mode. The loop's accesses drift across
// the slot counter's phase, so slots fall before an access reaches WB, in its
// wait, in its response cycle and in the cycle after it, where the commit
// moves on unless a take holds the slot. Each pass also takes a SLVERR fault,
// pairs a peripheral load behind an ALU instruction, and source 1 pulses
// every 73 cycles, so takes fall due while accesses wait.
// tb-args: +periph_mem=40000000:40000fff +periph_slverr=40001000:400010ff +periph_latency=5 +slot_phase=random +irq=300:1:1,301:1:0,373:1:1,374:1:0,446:1:1,447:1:0,519:1:1,520:1:0,592:1:1,593:1:0,665:1:1,666:1:0,738:1:1,739:1:0,811:1:1,812:1:0,884:1:1,885:1:0,957:1:1,958:1:0,1030:1:1,1031:1:0,1103:1:1,1104:1:0,1176:1:1,1177:1:0,1249:1:1,1250:1:0,1322:1:1,1323:1:0,1395:1:1,1396:1:0,1468:1:1,1469:1:0,1541:1:1,1542:1:0,1614:1:1,1615:1:0,1687:1:1,1688:1:0,1760:1:1,1761:1:0,1833:1:1,1834:1:0,1906:1:1,1907:1:0,1979:1:1,1980:1:0,2052:1:1,2053:1:0,2125:1:1,2126:1:0,2198:1:1,2199:1:0,2271:1:1,2272:1:0,2344:1:1,2345:1:0,2417:1:1,2418:1:0,2490:1:1,2491:1:0,2563:1:1,2564:1:0,2636:1:1,2637:1:0,2709:1:1,2710:1:0,2782:1:1,2783:1:0,2855:1:1,2856:1:0,2928:1:1,2929:1:0,3001:1:1,3002:1:0,3074:1:1,3075:1:0,3147:1:1,3148:1:0,3220:1:1,3221:1:0,3293:1:1,3294:1:0,3366:1:1,3367:1:0,3439:1:1,3440:1:0,3512:1:1,3513:1:0,3585:1:1,3586:1:0,3658:1:1,3659:1:0,3731:1:1,3732:1:0,3804:1:1,3805:1:0,3877:1:1,3878:1:0,3950:1:1,3951:1:0,4023:1:1,4024:1:0,4096:1:1,4097:1:0,4169:1:1,4170:1:0,4242:1:1,4243:1:0,4315:1:1,4316:1:0,4388:1:1,4389:1:0,4461:1:1,4462:1:0,4534:1:1,4535:1:0,4607:1:1,4608:1:0
// tb-seeds: 1 2 3 4
#include "periph.h"

#define CSR_MTCMARB 0x7C8
#define MIRQEN0 0xBC0
#define MIRQTRIG0 0xBC4
#define MIRQVEC 0xBC8
#define MIRQPRIO0 0xBD0
#define MIE_MEIE 0x800
#define PASSES 40
#define PULSES 60

  TEST_BEGIN
  TRAP_RECORD_ON
  P_SETUP
  li s8, 0

  // Source 1: rising edge, priority 5
  la t0, vectors
  csrw MIRQVEC, t0
  li t0, MIE_MEIE
  csrw mie, t0
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE
  li t0, 1
  csrw CSR_MTCMARB, t0

  li s6, 0
  li s7, PASSES
1:
  sw s7, 0(s1)
  lw t1, 0(s1)
  add s6, s6, t1
  addi t2, s6, 1
  lw t3, 4(s1)
  add s6, s6, t3
  lw t4, 0(s3)
  andi t5, s7, 3
2:
  addi t5, t5, -1
  bgez t5, 2b
  addi s7, s7, -1
  bnez s7, 1b
  csrw CSR_MTCMARB, zero

  // Sum of PASSES down to 1, one fault a pass, and the pulses taken
  CHECK_EQ s6, PASSES * (PASSES + 1) / 2, 2
  la t0, ams_trap_log
  lw t1, AMS_LOG_COUNT(t0)
  CHECK_EQ t1, PASSES, 3
  lw t1, AMS_LOG_CAUSE(t0)
  CHECK_EQ t1, 5, 4
  // Pulses that meet a masked stretch merge in the edge's pending bit
  beqz s8, 1f
  li t0, PULSES
  bgtu s8, t0, 1f
  TEST_PASS
1:
  TEST_FAIL 6

  .balign 8
handler_1:
  addi s8, s8, 1
  mret

irq_unexpected:
  TEST_FAIL 5

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  P_BUFFERS
