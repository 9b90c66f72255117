// Helpers for the interrupt programs: controller CSRs, vector tables, logs
#ifndef IRQ_H
#define IRQ_H

#include "ams_test.h"

// Layout must stay exactly as written, so the linker may not shorten code
.option norelax

#define MIRQEN0 0xBC0
#define MIRQEN1 0xBC1
#define MIRQPEND0 0xBC2
#define MIRQPEND1 0xBC3
#define MIRQTRIG0 0xBC4
#define MIRQTRIG1 0xBC5
#define MIRQTHRESH 0xBC6
#define MIRQLEVEL 0xBC7
#define MIRQVEC 0xBC8
#define MIRQID 0xBC9
#define MIRQPRIO0 0xBD0
#define MIRQPRIO1 0xBD1
#define MIRQPRIO7 0xBD7

#define MIE_MEIE 0x800
#define MCAUSE_EXTERNAL 0x8000000B

// Cycles from a line change to the handler's first mcycle read. The line
// changes right after the edge that begins cycle C, the controller sees it
// in C + 2 (cycle 0 of the entry), takes it at WB in C + 4, the handler's
// first instruction issues in C + 11 and a csrr there reads C + 14.
#define IRQ_TAKE 4
#define IRQ_HANDLER_READ 14

// The next label lies \offset bytes into a fetch packet
.macro AT_OFFSET offset
  .balign 8
  .rept \offset / 2
  c.nop
  .endr
.endm

// Vector table base, MEIE and a default exception handler; the caller sets
// the sources up and then MIE
.macro IRQ_INIT table
  la t0, \table
  csrw MIRQVEC, t0
  li t0, MIE_MEIE
  csrw mie, t0
  la s2, irq_log
.endm

// Handler for a source nobody expects: 0x200 plus its number to tohost
.macro IRQ_UNEXPECTED
  .balign 4
irq_unexpected:
  csrr t6, MIRQID
  addi t6, t6, 0x200
  la t5, tohost
  sw t6, 0(t5)
1:
  j 1b
.endm

// Wait for the sync pulse on source 0 (level, priority 0, enabled): a
// one-cycle pulse after the edge that begins cycle A lets this wfi commit in
// A + 4 and the next instruction issue in A + 8. Priority 0 never requests.
#define SYNC_NEXT_ISSUE 8
.macro SYNC_ENABLE
  csrsi MIRQEN0, 1
.endm

// Log words in DTCM, reached through s2
.macro IRQ_LOG words
  .section .data
  .balign 8
  .globl irq_log
irq_log:
  .rept \words
  .word 0
  .endr
  .section .text
.endm

#endif
