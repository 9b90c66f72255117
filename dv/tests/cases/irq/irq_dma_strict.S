// Interrupts under DMA traffic in strict mode. The slave port reads and
// writes DTCM and reads ITCM around the hart, with random delays, bursts
// outside the map and TCM errors in its own regions, while two edge sources
// interrupt the DMA work loop. Strict mode gives the slave port no cycle the
// hart wants, so no commit may move: every entry reads mcycle exactly 14
// cycles after its line change, and the two pairs at the end chain.
// tb-args: +dma_traffic +dma_delay=2 +dma_decerr +dma_double=2 +dma_single=2 +dma_readback=@dma_dtcm_buffer:40 +irq=600:4:1,601:4:0,1031:9:1,1032:9:0,1462:4:1,1463:4:0,1893:9:1,1894:9:0,2324:4:1,2325:4:0,2755:9:1,2756:9:0,3186:4:1,3187:4:0,3617:9:1,3618:9:0,4048:4:1,4049:4:0,4479:9:1,4480:9:0,5000:4:1,5000:9:1,5001:4:0,5001:9:0,5300:4:1,5300:9:1,5301:4:0,5301:9:0
// tb-seeds: 1 2 3
#include "irq.h"
#include "../dma/dma_program.h"

#define SINGLES 10
#define PAIRS 2
#define ENTRIES (SINGLES + 2 * PAIRS)

// Log: count, then the handler's first mcycle read and mirqid of each entry
#define LOG_COUNT 0
#define LOG_CYCLE 4
#define LOG_ID (LOG_CYCLE + 4 * ENTRIES)

  TEST_BEGIN
  IRQ_INIT vectors

  // Source 4 edge at priority 3, source 9 edge at priority 8
  li t0, 0x210
  csrw MIRQTRIG0, t0
  li t0, 0x30000
  csrw MIRQPRIO0, t0
  li t0, 0x80
  csrw MIRQPRIO1, t0
  li t0, 0x210
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  // The work loop owns s2 to s6, so the handlers reach the log through s8
  DMA_WORK 4, 40

  la s2, irq_log
  li t2, ENTRIES
1:
  lw t1, LOG_COUNT(s2)
  bne t1, t2, 1b

  // Single entries: the read 14 cycles after the line change, and the source
  la t0, single_cycles
  addi t1, s2, LOG_CYCLE
  li t2, SINGLES
2:
  lw t3, 0(t0)
  lw t4, 0(t1)
  sub t4, t4, t3
  CHECK_EQ t4, 14, 2
  lw t3, 4 * SINGLES(t0)
  lw t4, LOG_ID - LOG_CYCLE(t1)
  CHECK_REG t3, t4, 3
  addi t0, t0, 4
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 2b

  // Pairs: source 9 first, source 4 chained from its mret
  li t2, PAIRS
3:
  lw t4, LOG_ID - LOG_CYCLE(t1)
  CHECK_EQ t4, 9, 4
  lw t4, LOG_ID - LOG_CYCLE + 4(t1)
  CHECK_EQ t4, 4, 5
  addi t1, t1, 8
  addi t2, t2, -1
  bnez t2, 3b

  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0x00, 6
  TEST_PASS

// The first instruction reads mcycle. Handlers use s7 to s10 only.
.macro HANDLER
  csrr s7, mcycle
  la s8, irq_log
  lw s9, LOG_COUNT(s8)
  slli s10, s9, 2
  add s10, s10, s8
  sw s7, LOG_CYCLE(s10)
  csrr s7, MIRQID
  sw s7, LOG_ID(s10)
  addi s9, s9, 1
  sw s9, LOG_COUNT(s8)
  mret
.endm

  AT_OFFSET 4
handler_4:
  HANDLER
  AT_OFFSET 2
handler_9:
  HANDLER

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, irq_unexpected, irq_unexpected, irq_unexpected, handler_4
  .word irq_unexpected, irq_unexpected, irq_unexpected, irq_unexpected, handler_9

  .section .rodata
  .balign 4
single_cycles:
  .word 600, 1031, 1462, 1893, 2324, 2755, 3186, 3617, 4048, 4479
single_ids:
  .word 4, 9, 4, 9, 4, 9, 4, 9, 4, 9

  IRQ_LOG 1 + 2 * ENTRIES
  DMA_BUFFERS
