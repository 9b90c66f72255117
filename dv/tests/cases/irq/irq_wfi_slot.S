// wfi in slot mode. A wfi that wakes in a slot cycle commits in the next
// cycle, because nothing commits in a slot, while an interrupt taken from a
// waiting wfi holds the slot off and is taken in the cycle the request shows.
// Source 1 (priority 0, edge) wakes the wfi 16 times with MIE clear, 61
// cycles apart, and source 2 (priority 5, edge) interrupts it 16 times, 67
// cycles apart, so both meet every phase of the slot counter.
// tb-args: +slot_phase=random +irq=400:1:1,401:1:0,461:1:1,462:1:0,522:1:1,523:1:0,583:1:1,584:1:0,644:1:1,645:1:0,705:1:1,706:1:0,766:1:1,767:1:0,827:1:1,828:1:0,888:1:1,889:1:0,949:1:1,950:1:0,1010:1:1,1011:1:0,1071:1:1,1072:1:0,1132:1:1,1133:1:0,1193:1:1,1194:1:0,1254:1:1,1255:1:0,1315:1:1,1316:1:0,1500:2:1,1501:2:0,1567:2:1,1568:2:0,1634:2:1,1635:2:0,1701:2:1,1702:2:0,1768:2:1,1769:2:0,1835:2:1,1836:2:0,1902:2:1,1903:2:0,1969:2:1,1970:2:0,2036:2:1,2037:2:0,2103:2:1,2104:2:0,2170:2:1,2171:2:0,2237:2:1,2238:2:0,2304:2:1,2305:2:0,2371:2:1,2372:2:0,2438:2:1,2439:2:0,2505:2:1,2506:2:0
// tb-seeds: 1 2 3 4
#include "irq.h"

#define CSR_MTCMARB 0x7C8
#define WAKES 16
#define TAKES 16

// Log: count, then an mcycle read after each wake and in each handler
#define LOG_COUNT 0
#define LOG_CYCLE 4

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x500
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0
  li t0, 1
  csrw CSR_MTCMARB, t0

  // Wakes: the wfi commits in C + 4, or C + 5 when C + 4 is a slot, and the
  // csrr after it reads 7 cycles later, or 8 with a slot between
  li s3, WAKES
1:
  wfi
  csrr t3, mcycle
  lw t4, LOG_COUNT(s2)
  slli t5, t4, 2
  add t5, t5, s2
  sw t3, LOG_CYCLE(t5)
  addi t4, t4, 1
  sw t4, LOG_COUNT(s2)
  li t0, 2
  csrw MIRQPEND0, t0
  addi s3, s3, -1
  bnez s3, 1b

  // Takes from a waiting wfi
  csrsi mstatus, AMS_MSTATUS_MIE
  li s3, TAKES
2:
  wfi
  addi s3, s3, -1
  bnez s3, 2b
  csrci mstatus, AMS_MSTATUS_MIE
  csrw CSR_MTCMARB, zero

  // Wakes read 11 or 12 cycles after the line change, handlers 14 or 15
  la t0, line_cycles
  addi t1, s2, LOG_CYCLE
  li t2, WAKES + TAKES
  li s4, 11
3:
  li t3, WAKES + TAKES - WAKES
  bne t2, t3, 4f
  li s4, 14
4:
  lw t3, 0(t0)
  lw t4, 0(t1)
  sub t4, t4, t3
  sub t4, t4, s4
  li t3, 1
  bleu t4, t3, 5f
  TEST_FAIL 2
5:
  addi t0, t0, 4
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 3b
  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, WAKES + TAKES, 3
  TEST_PASS

  .balign 8
handler_2:
  csrr s5, mcycle
  lw s6, LOG_COUNT(s2)
  slli s7, s6, 2
  add s7, s7, s2
  sw s5, LOG_CYCLE(s7)
  addi s6, s6, 1
  sw s6, LOG_COUNT(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, irq_unexpected, handler_2

  .section .rodata
  .balign 4
line_cycles:
  .set k, 0
  .rept WAKES
  .word 400 + 61 * k
  .set k, k + 1
  .endr
  .set k, 0
  .rept TAKES
  .word 1500 + 67 * k
  .set k, k + 1
  .endr

  IRQ_LOG 1 + WAKES + TAKES
