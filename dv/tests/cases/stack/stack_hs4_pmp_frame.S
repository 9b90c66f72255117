// A locked PMP region denies each of the ten frame writes in turn. The
// thread places x2 so that doubleword k of the frame falls on a locked
// word, with two locked words for the two alignments. The handler's first
// instruction is a store to a peripheral, which must never go out, since
// the frame fault flushes the handler. The fault handler checks the cause,
// the denied address, the state the take left, x2, the doublewords written
// before the denial and those never written after it.
// tb-args: +periph_mem=40000000:40000fff +irq=800:1:1,801:1:0,1400:1:1,1401:1:0,2000:1:1,2001:1:0,2600:1:1,2601:1:0,3200:1:1,3201:1:0,3800:1:1,3801:1:0,4400:1:1,4401:1:0,5000:1:1,5001:1:0,5600:1:1,5601:1:0,6200:1:1,6201:1:0
#include "stack.h"
#include "../pmp/pmp.h"

#define SEED_T 0x03000000
#define FCSR_T 0x3C
#define MARKER 0x5A5A5A5A
#define PERIPH_WORD 0x40000100
#define DOUBLEWORDS 10
#define STATUS_T STATUS_WORD(1, PRIV_M, 0, 0, 0, 0, 0, PRIV_M)

// The even locked word is 16-byte aligned, the odd one 8 bytes past it
#define LOCKED_EVEN 0x80
#define LOCKED_ODD 0x188

#define LOG_FAULTS 0

  TEST_BEGIN
  IRQ_INIT vectors
  la t0, fault_handler
  csrw mtvec, t0
  csrsi MIRQTRIG0, 2
  li t0, 0x50
  csrw MIRQPRIO0, t0
  csrsi MIRQEN0, 2
  csrwi MSTACK, MSTACK_EN
  li t0, FCSR_T
  csrw CSR_FCSR, t0
  li s9, PERIPH_WORD
  li s8, 0xFEEDFACE
  mv s1, sp

  // Both words locked without any permission, so M-mode is denied too
  PMP_ADDR_AT 0, frames+LOCKED_EVEN, 0
  PMP_CFG 0, PMP_L | PMP_NAPOT
  PMP_ADDR_AT 1, frames+LOCKED_ODD, 0
  PMP_CFG 1, PMP_L | PMP_NAPOT

  // One step a doubleword: x2 from the table, the frame area marked
  la s4, placements
  li s5, 0
step:
  lw s6, 0(s4)
  addi s7, s6, -FRAME_BYTES
  slli t0, s5, 3
  mv t1, s7
  li t2, MARKER
1:
  beqz t0, 2f
  sw t2, 0(t1)
  sw t2, 4(t1)
  addi t1, t1, 8
  addi t0, t0, -8
  j 1b
2:
  addi t1, t1, 8
  addi t0, s6, 0
3:
  bgeu t1, t0, 4f
  sw t2, 0(t1)
  sw t2, 4(t1)
  addi t1, t1, 8
  j 3b
4:
  MSTATUS_KNOWN
  mv sp, s6
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
  addi s3, s5, 1
spin:
  lw s10, LOG_FAULTS(s2)
  bne s10, s3, spin
spin_end:
  csrci mstatus, AMS_MSTATUS_MIE
  CHECK_FRAME_REGS SEED_T, 2
  CHECK_REG sp, s6, 3
  addi s4, s4, 4
  addi s5, s5, 1
  li s10, DOUBLEWORDS
  bne s5, s10, step

  mv sp, s1
  lw s10, 0(s9)
  SCHECK s10, 0, 4
  csrr s10, MSTACK
  SCHECK s10, MSTACK_EN, 5
  TEST_PASS

  // Never completes: the frame fault flushes it
  .balign 8
handler:
  sw s8, 0(s9)
  TEST_FAIL 10

  // The frame fault: s6 is x2 before the entry, s7 the base, s5 the
  // denied doubleword
  .balign 4
fault_handler:
  csrr s10, mcause
  SCHECK s10, MCAUSE_STORE_FAULT, 20
  slli s10, s5, 3
  add s10, s10, s7
  csrr s11, mtval
  CHECK_REG s10, s11, 21
  csrr s10, mepc
  la s11, spin
  bltu s10, s11, 5f
  la s11, spin_end
  bltu s10, s11, 6f
5:
  TEST_FAIL 22
6:
  CHECK_REG sp, s6, 23
  csrr s10, mstatus
  li s11, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE | AMS_MSTATUS_MIE
  and s10, s10, s11
  SCHECK s10, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE, 24
  csrr s10, MSTACK
  SCHECK s10, MSTACK_EN, 25
  csrr s10, MIRQLEVEL
  SCHECK s10, 0x05, 26
  csrr s10, MIRQID
  SCHECK s10, 1, 27

  // Written below the denied doubleword, untouched above it
  li s10, 0
7:
  beq s10, s5, 10f
  slli s11, s10, 3
  add s11, s11, s7
  lw s0, 0(s11)
  lw s11, 4(s11)
  bltu s10, s5, 8f
  li s3, MARKER
  bne s0, s3, 9f
  bne s11, s3, 9f
  j 10f
8:
  la s3, expected_frame
  slli s4, s10, 3
  add s3, s3, s4
  lw s4, 4(s3)
  bne s11, s4, 9f
  lw s4, 0(s3)
  bnez s10, 11f
  csrr s4, mepc
11:
  bne s0, s4, 9f
10:
  addi s10, s10, 1
  li s11, DOUBLEWORDS
  bne s10, s11, 7b

  // Back to the thread's step with its table pointer
  la s4, placements
  slli s10, s5, 2
  add s4, s4, s10
  addi s3, s5, 1
  lw s10, LOG_FAULTS(s2)
  addi s10, s10, 1
  sw s10, LOG_FAULTS(s2)
  mret
9:
  TEST_FAIL 28

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  // x2 before the entry for each denied doubleword k: the locked word
  // minus 8k plus the frame, 16-byte aligned
  .balign 4
placements:
  .word frames + LOCKED_EVEN + 80 - 0, frames + LOCKED_ODD + 80 - 8
  .word frames + LOCKED_EVEN + 80 - 16, frames + LOCKED_ODD + 80 - 24
  .word frames + LOCKED_EVEN + 80 - 32, frames + LOCKED_ODD + 80 - 40
  .word frames + LOCKED_EVEN + 80 - 48, frames + LOCKED_ODD + 80 - 56
  .word frames + LOCKED_EVEN + 80 - 64, frames + LOCKED_ODD + 80 - 72

  .balign 8
expected_frame:
  .word 0, STATUS_T
  .word PATTERN(SEED_T, 1), PATTERN(SEED_T, 5), PATTERN(SEED_T, 6), PATTERN(SEED_T, 7)
  .word PATTERN(SEED_T, 10), PATTERN(SEED_T, 11), PATTERN(SEED_T, 12), PATTERN(SEED_T, 13)
  .word PATTERN(SEED_T, 14), PATTERN(SEED_T, 15), PATTERN(SEED_T, 16), PATTERN(SEED_T, 17)
  .word PATTERN(SEED_T, 28), PATTERN(SEED_T, 29), PATTERN(SEED_T, 30), PATTERN(SEED_T, 31)
  .word FCSR_T, 0

  .section .bss
  .balign 256
frames:
  .space 0x200

  IRQ_LOG 2
