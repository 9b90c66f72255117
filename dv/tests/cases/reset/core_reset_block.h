// Programs for the core reset block: a held slot and an ECC report cut by
// the first blocked cycle
#ifndef CORE_RESET_BLOCK_H
#define CORE_RESET_BLOCK_H

#include "../irq/irq.h"

#define CSR_MTCMARB 0x7C8
#define CSR_MITCMERR 0x7D0
#define CSR_MDTCMERR 0x7D2

// Slot mode from the start, source 1 edge-triggered at priority 5, and a
// thread that spins on DTCM loads until the handler has run. With slot
// phase 0 the line change in cycle 312 is taken in 316 and the slot of 319
// falls inside the entry. The slave write into held_target is offered in
// cycle 310, so it waits for that slot. The core reset cuts the first run,
// and the rerun sees the same write and entry again without a reset.
.macro HELD_SLOT_BODY
  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 1
  csrw CSR_MTCMARB, t0
  li t0, 0x2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 0x2
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE

1:
  lw t1, 0(s2)
  beqz t1, 1b
  TEST_PASS

  .balign 8
handler_1:
  li t1, 1
  sw t1, 0(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  // Never fetched nor loaded, so the rerun may find either value
  .balign 8
held_target:
  .word 0x0badc0de, 0x0badf00d
held_source:
  .word 0x600df00d, 0x5eed1e55

  .section .bss
  .balign 8
  .globl irq_log
irq_log:
  .space 8
  .section .text
.endm

// Both captures are read first, which the testbench checks in the rerun,
// then one load of a word with a flipped bit (in DTCM, or in ITCM with
// \itcm set). The core reset falls around that load's report.
.macro ECC_REPORT_BODY itcm
  TEST_BEGIN
  csrr a0, CSR_MITCMERR
  csrr a1, CSR_MDTCMERR
  .if \itcm
  la t0, ecc_itcm_word
  .else
  la t0, ecc_dtcm_word
  .endif
  nop
  nop
  lw t1, 0(t0)
  li t2, 0x13579bdf
  CHECK_EQ t1, 0x13579bdf, 2
  TEST_PASS

  // Far enough behind the code that fetch never reads it ahead
  .balign 8
  .space 256
ecc_itcm_word:
  .word 0x13579bdf, 0x2468ace0

  .section .data
  .balign 8
ecc_dtcm_word:
  .word 0x13579bdf, 0x2468ace0
  .section .text
.endm

#endif
