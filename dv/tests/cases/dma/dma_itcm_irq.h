// Slave writes into ITCM during interrupt entries and tail chains. Source 1
// pulses 32 times, 53 cycles apart, and a write is presented 6 cycles before
// each of the first 16 pulses and 2 cycles before the others, so its slot
// falls at every distance from the take, inside the hold window or before
// it. Then 16 pairs of sources 3 and 2, 67 cycles apart, chain from the
// first handler's mret, with a write presented 14 cycles after each pair. The thread keeps loads, stores, a multiply and a
// divide in flight, and each handler logs its first mcycle read.
#include "../irq/irq.h"

#define CSR_MTCMARB 0x7C8
#define PULSES 32
#define CHAINS 16
#define ENTRIES (PULSES + 2 * CHAINS)

#define LOG_COUNT 0
#define LOG_CYCLE 4
#define LOG_ID (LOG_CYCLE + 4 * ENTRIES)

.macro DMA_ITCM_IRQ_BODY slot_mode
  TEST_BEGIN
  IRQ_INIT vectors

  // Sources 1 to 3 edge-triggered at priorities 5, 3 and 6
  li t0, 0xe
  csrw MIRQTRIG0, t0
  li t0, 0x6350
  csrw MIRQPRIO0, t0
  li t0, 0xe
  csrw MIRQEN0, t0
  li t0, \slot_mode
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
  csrw CSR_MTCMARB, zero

  // Every pulse: the handler's read 14 to 21 cycles after the line change.
  // A slot that writes while the read is in EX, MEM or WB (held to the end of
  // the entry or falling just after it) fetches the handler again.
  la t0, pulse_cycles
  addi t1, s2, LOG_CYCLE
  li t2, PULSES
2:
  lw t3, 0(t0)
  lw t4, 0(t1)
  sub t4, t4, t3
  addi t4, t4, -14
  li t3, 7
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

  // Words the slave port writes, and what it writes there
  .balign 8
itcm_target:
  .word 0, 0
itcm_source:
  .word 0x5a5a0001, 0xa5a50002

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
.endm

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
