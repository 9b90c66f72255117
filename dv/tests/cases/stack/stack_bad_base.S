// Bad frame bases. Entries with x2 not 16-byte aligned, with the frame
// reaching below DTCM and with it reaching above DTCM write nothing and end
// in a store access fault with mtval the base. Stacked mrets with x2 not
// aligned and outside DTCM read nothing and take a load access fault with
// mtval x2, after which the fault handler puts x2 back and sets FRAME, and
// its own mret unstacks the thread.
// tb-args: +irq=700:1:1,701:1:0,1300:1:1,1301:1:0,1900:1:1,1901:1:0,2500:2:1,2501:2:0,3100:2:1,3101:2:0
#include "stack.h"

#define SEED_T 0x05000000
#define SEED_H 0x05800000
#define MARKER 0x5A5A5A5A
#define DTCM_BASE 0x80100000
#define DTCM_END 0x80108000
#define ENTRY_PHASES 3

#define LOG_PHASE 0

  .section .data
  .balign 64
low_words:
  .rept 16
  .word MARKER
  .endr

  TEST_BEGIN
  IRQ_INIT vectors
  la t0, fault_handler
  csrw mtvec, t0
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x650
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  mv s1, sp
  la t0, low_words
  li t1, DTCM_BASE
  CHECK_REG t0, t1, 2

  // Entries: x2 misaligned, the frame below DTCM, the frame above DTCM
  la s4, entry_table
  li s5, 0
1:
  lw s6, 0(s4)
  lw s7, 4(s4)
  lw t2, 8(s4)
  mv t0, s7
  li t1, MARKER
2:
  sw t1, 0(t0)
  addi t0, t0, 4
  addi t2, t2, -1
  bnez t2, 2b
  MSTATUS_KNOWN
  mv sp, s6
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
  addi s3, s5, 1
spin:
  lw s10, LOG_PHASE(s2)
  bne s10, s3, spin
spin_end:
  csrci mstatus, AMS_MSTATUS_MIE
  CHECK_FRAME_REGS SEED_T, 3
  CHECK_REG sp, s6, 4
  mv sp, s1

  // Nothing written: the frame's words inside DTCM still hold the marker,
  // tohost and the word below it left out
  mv s8, s7
  lw s9, 8(s4)
  slli s9, s9, 2
  add s9, s9, s7
4:
  lw s10, 0(s8)
  SCHECK s10, MARKER, 5
  addi s8, s8, 4
  bne s8, s9, 4b
  addi s4, s4, 12
  addi s5, s5, 1
  li s10, ENTRY_PHASES
  bne s5, s10, 1b

  // Stacked mrets from x2 misaligned and x2 in ITCM
  MSTATUS_KNOWN
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
  li s3, ENTRY_PHASES + 2
5:
  lw s10, LOG_PHASE(s2)
  bne s10, s3, 5b
  CHECK_FRAME_REGS SEED_T, 6
  CHECK_REG sp, s1, 7
  csrr s10, MSTACK
  SCHECK s10, MSTACK_EN, 8
  csrr s10, MIRQLEVEL
  SCHECK s10, 0, 9
  TEST_PASS

  // Never completes: the frame fault flushes it
  .balign 8
handler_1:
  TEST_FAIL 10

  // Source 2: a good frame, then an mret from a bad x2
  .balign 8
handler_2:
  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, 11
  lw t0, LOG_PHASE(s2)
  li t1, ENTRY_PHASES
  addi sp, sp, 8
  beq t0, t1, 6f
  li sp, 0x80000000
6:
  FILL_FRAME_REGS SEED_H
bad_mret:
  mret

  .balign 4
fault_handler:
  lw s0, LOG_PHASE(s2)
  li s10, ENTRY_PHASES
  bgeu s0, s10, mret_fault

  // Entry fault: nothing changed but FRAME, x2 as before
  csrr s10, mcause
  SCHECK s10, MCAUSE_STORE_FAULT, 20
  addi s10, s6, -FRAME_BYTES
  csrr s11, mtval
  CHECK_REG s10, s11, 21
  CHECK_REG sp, s6, 22
  csrr s10, mepc
  la s11, spin
  bltu s10, s11, 7f
  la s11, spin_end
  bltu s10, s11, 8f
7:
  TEST_FAIL 23
8:
  csrr s10, MSTACK
  SCHECK s10, MSTACK_EN, 24
  csrr s10, MIRQLEVEL
  SCHECK s10, 0x05, 25
  csrr s10, mstatus
  li s11, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE | AMS_MSTATUS_MIE
  and s10, s10, s11
  SCHECK s10, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE, 26
  addi s0, s0, 1
  sw s0, LOG_PHASE(s2)
  mret

  // Mret fault: nothing read, FRAME moved to PFRAME, x2 still bad
mret_fault:
  CHECK_FRAME_REGS SEED_H, 30
  csrr s10, mcause
  SCHECK s10, MCAUSE_LOAD_FAULT, 31
  csrr s10, mtval
  CHECK_REG s10, sp, 32
  csrr s10, mepc
  la s11, bad_mret
  CHECK_REG s10, s11, 33
  csrr s10, MSTACK
  SCHECK s10, MSTACK_EN | MSTACK_PFRAME, 34
  csrr s10, MIRQLEVEL
  SCHECK s10, 0x66, 35
  addi s10, s1, 8 - FRAME_BYTES
  li s11, ENTRY_PHASES
  beq s0, s11, 9f
  li s10, 0x80000000
9:
  CHECK_REG sp, s10, 36

  // The thread's frame is still there: unstack it by hand
  addi sp, s1, -FRAME_BYTES
  csrsi MSTACK, MSTACK_FRAME
  addi s0, s0, 1
  sw s0, LOG_PHASE(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1, handler_2

  // x2 before each entry, and the frame's words inside DTCM that the check
  // covers
  .balign 4
entry_table:
  .word 0x80107BE8, 0x80107BE8 - FRAME_BYTES, 20
  .word DTCM_BASE + 64, DTCM_BASE, 16
  .word DTCM_END + 16, DTCM_END - 64, 12

  IRQ_LOG 2
