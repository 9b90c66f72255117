// Slot mode during interrupt entries. A slot due in the take cycle or in the
// seven cycles after it is held and happens right after the handler's first
// issue, so entry keeps its 10 cycles. Source 1 pulses 16 times, 53 cycles
// apart, which puts the take at every phase of the slot counter, and the
// handler's first mcycle read comes 14 cycles after the line change, or 15
// when a slot falls on the handler's first EX cycle or just behind it. Then
// 16 pairs of sources 3 and 2, 67 cycles apart, chain at every phase. The thread
// keeps loads, stores, a multiply and a divide in flight meanwhile, and the
// DMA master uses the slots in its own regions.
// tb-args: +slot_phase=random +dma_traffic +dma_delay=1 +dma_single=2 +irq=400:1:1,401:1:0,453:1:1,454:1:0,506:1:1,507:1:0,559:1:1,560:1:0,612:1:1,613:1:0,665:1:1,666:1:0,718:1:1,719:1:0,771:1:1,772:1:0,824:1:1,825:1:0,877:1:1,878:1:0,930:1:1,931:1:0,983:1:1,984:1:0,1036:1:1,1037:1:0,1089:1:1,1090:1:0,1142:1:1,1143:1:0,1195:1:1,1196:1:0,1300:2:1,1300:3:1,1301:2:0,1301:3:0,1367:2:1,1367:3:1,1368:2:0,1368:3:0,1434:2:1,1434:3:1,1435:2:0,1435:3:0,1501:2:1,1501:3:1,1502:2:0,1502:3:0,1568:2:1,1568:3:1,1569:2:0,1569:3:0,1635:2:1,1635:3:1,1636:2:0,1636:3:0,1702:2:1,1702:3:1,1703:2:0,1703:3:0,1769:2:1,1769:3:1,1770:2:0,1770:3:0,1836:2:1,1836:3:1,1837:2:0,1837:3:0,1903:2:1,1903:3:1,1904:2:0,1904:3:0,1970:2:1,1970:3:1,1971:2:0,1971:3:0,2037:2:1,2037:3:1,2038:2:0,2038:3:0,2104:2:1,2104:3:1,2105:2:0,2105:3:0,2171:2:1,2171:3:1,2172:2:0,2172:3:0,2238:2:1,2238:3:1,2239:2:0,2239:3:0,2305:2:1,2305:3:1,2306:2:0,2306:3:0
// tb-seeds: 1 2 3 4
#include "irq.h"

#define CSR_MTCMARB 0x7C8
#define PULSES 16
#define CHAINS 16
#define ENTRIES (PULSES + 2 * CHAINS)

// Log: count, then the handler's first mcycle read and mirqid of each entry
#define LOG_COUNT 0
#define LOG_CYCLE 4
#define LOG_ID (LOG_CYCLE + 4 * ENTRIES)

  TEST_BEGIN
  IRQ_INIT vectors

  // Sources 1 to 3 edge-triggered at priorities 5, 3 and 6
  li t0, 0xe
  csrw MIRQTRIG0, t0
  li t0, 0x6350
  csrw MIRQPRIO0, t0
  li t0, 0xe
  csrw MIRQEN0, t0
  li t0, 1
  csrw CSR_MTCMARB, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  // Work until every entry has logged. Only s4 to s6 belong to the handlers.
  la s3, work_word
  la s7, work_table
  li t5, ENTRIES
  li a0, 1
1:
  lw t1, 0(s3)
  addi t1, t1, 3
  sw t1, 0(s3)
  lw t2, 0(s7)
  add a0, a0, t2
  mul a1, a0, t1
  div a2, a1, t2
  add a0, a0, a2
  lw t0, LOG_COUNT(s2)
  bne t0, t5, 1b

  // Every pulse: the handler's read 14 or 15 cycles after the line change
  csrw CSR_MTCMARB, zero
  la t0, pulse_cycles
  addi t1, s2, LOG_CYCLE
  li t2, PULSES
2:
  lw t3, 0(t0)
  lw t4, 0(t1)
  sub t4, t4, t3
  addi t4, t4, -14
  li t3, 1
  bleu t4, t3, 3f
  TEST_FAIL 2
3:
  lw t4, LOG_ID - LOG_CYCLE(t1)
  CHECK_EQ t4, 1, 3
  addi t0, t0, 4
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 2b

  // Every pair: source 3 first, then source 2 chained from its mret
  li t2, CHAINS
4:
  lw t4, LOG_ID - LOG_CYCLE(t1)
  CHECK_EQ t4, 3, 4
  lw t4, LOG_ID - LOG_CYCLE + 4(t1)
  CHECK_EQ t4, 2, 5
  addi t1, t1, 8
  addi t2, t2, -1
  bnez t2, 4b

  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0x00, 6
  TEST_PASS

// The first instruction reads mcycle
.macro HANDLER
  csrr s4, mcycle
  lw s5, LOG_COUNT(s2)
  slli s6, s5, 2
  add s6, s6, s2
  sw s4, LOG_CYCLE(s6)
  csrr s4, MIRQID
  sw s4, LOG_ID(s6)
  addi s5, s5, 1
  sw s5, LOG_COUNT(s2)
  mret
.endm

  .balign 8
handler_1:
  HANDLER
  AT_OFFSET 2
handler_2:
  HANDLER
  AT_OFFSET 6
handler_3:
  HANDLER

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1, handler_2, handler_3

  .section .rodata
  .balign 4
pulse_cycles:
  .set k, 0
  .rept PULSES
  .word 400 + 53 * k
  .set k, k + 1
  .endr
work_table:
  .word 7

  .section .data
  .balign 4
work_word:
  .word 0

  IRQ_LOG 1 + 2 * ENTRIES
