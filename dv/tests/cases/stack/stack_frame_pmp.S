// A stacked mret whose frame read is refused by the PMP: a locked NAPOT
// entry of 8 bytes without read permission covers DW4 of a hand-built frame,
// so machine mode may not read it. The reads end at DW4 with a load access
// fault at the mret, mtval the doubleword's address, DW1 to DW3 restored and
// nothing from DW4 on; x2 stays at the frame and fcsr is not restored.
#include "stack.h"

#define SEED_F 0x06000000
#define SEED_PRE 0x06800000
#define FCSR_F 0x47
#define FCSR_PRE 0x12
#define FRAME_STATUS STATUS_WORD(0, PRIV_M, 0, 0, 0, 0, 0, PRIV_M)

#define LOG_COUNT 0
#define LOG_MSTACK 4
#define LOG_EPC 8

// Locked NAPOT entry of 8 bytes, no permission
#define PMP_LOCKED_NAPOT_NONE 0x98

// One stacked mret from a hand-built frame
.macro MRET_FROM frame, label
  li t0, FCSR_PRE
  csrw CSR_FCSR, t0
  csrwi MSTACK, MSTACK_EN | MSTACK_FRAME
  la sp, \frame
  FILL_FRAME_REGS SEED_PRE
\label:
  mret
.endm

// What the fault handler saw; s10 and s11 only
.macro CHECK_FAULT k, frame, label, code
  la s10, fault_log
  lw s11, LOG_COUNT(s10)
  SCHECK s11, \k + 1, \code
  lw s11, LOG_MSTACK(s10)
  SCHECK s11, MSTACK_EN | MSTACK_PFRAME, \code + 1
  lw s11, LOG_EPC(s10)
  la s10, \label
  CHECK_REG s10, s11, \code + 2
  csrr s10, mcause
  SCHECK s10, MCAUSE_LOAD_FAULT, \code + 3
  la s11, \frame + 8 * \k
  csrr s10, mtval
  CHECK_REG s10, s11, \code + 4
  la s11, \frame
  CHECK_REG sp, s11, \code + 5
  csrr s10, CSR_FCSR
  SCHECK s10, FCSR_PRE, \code + 6
.endm

  TEST_BEGIN
  la t0, fault_handler
  csrw mtvec, t0
  MSTATUS_KNOWN

  // Lock DW4 of the frame against machine-mode reads
  la t0, frame_pmp_dw4
  srli t0, t0, 2
  csrw pmpaddr0, t0
  li t0, PMP_LOCKED_NAPOT_NONE
  csrw pmpcfg0, t0

  MRET_FROM frame_pmp, mret_pmp
  CHECK_FAULT 4, frame_pmp, mret_pmp, 20
  SCHECK ra, PATTERN(SEED_F, 1), 27
  SCHECK t0, PATTERN(SEED_F, 5), 27
  SCHECK t1, PATTERN(SEED_F, 6), 27
  SCHECK t2, PATTERN(SEED_F, 7), 27
  SCHECK a0, PATTERN(SEED_F, 10), 27
  SCHECK a1, PATTERN(SEED_F, 11), 27
  SCHECK a2, PATTERN(SEED_PRE, 12), 28
  SCHECK a3, PATTERN(SEED_PRE, 13), 28
  SCHECK a4, PATTERN(SEED_PRE, 14), 28
  SCHECK a5, PATTERN(SEED_PRE, 15), 28
  SCHECK a6, PATTERN(SEED_PRE, 16), 28
  SCHECK a7, PATTERN(SEED_PRE, 17), 28
  SCHECK t3, PATTERN(SEED_PRE, 28), 28
  SCHECK t4, PATTERN(SEED_PRE, 29), 28
  SCHECK t5, PATTERN(SEED_PRE, 30), 28
  SCHECK t6, PATTERN(SEED_PRE, 31), 28
  TEST_PASS

  // Where the frame would return to, had the mret not faulted
resume_never:
  TEST_FAIL 2

  // Log the fault, clear PFRAME and go on after the mret; s10 and s11 only
  .balign 4
fault_handler:
  la s10, fault_log
  lw s11, LOG_COUNT(s10)
  addi s11, s11, 1
  sw s11, LOG_COUNT(s10)
  csrr s11, MSTACK
  sw s11, LOG_MSTACK(s10)
  csrr s11, mepc
  sw s11, LOG_EPC(s10)
  addi s11, s11, 4
  csrw mepc, s11
  csrwi MSTACK, MSTACK_EN
  mret

  .section .data
  .balign 8
fault_log:
  .word 0, 0, 0, 0

  .balign 16
frame_pmp:
frame_pmp_dw0:
  .word resume_never, FRAME_STATUS
frame_pmp_dw1:
  .word PATTERN(SEED_F, 1), PATTERN(SEED_F, 5)
frame_pmp_dw2:
  .word PATTERN(SEED_F, 6), PATTERN(SEED_F, 7)
frame_pmp_dw3:
  .word PATTERN(SEED_F, 10), PATTERN(SEED_F, 11)
frame_pmp_dw4:
  .word PATTERN(SEED_F, 12), PATTERN(SEED_F, 13)
frame_pmp_dw5:
  .word PATTERN(SEED_F, 14), PATTERN(SEED_F, 15)
frame_pmp_dw6:
  .word PATTERN(SEED_F, 16), PATTERN(SEED_F, 17)
frame_pmp_dw7:
  .word PATTERN(SEED_F, 28), PATTERN(SEED_F, 29)
frame_pmp_dw8:
  .word PATTERN(SEED_F, 30), PATTERN(SEED_F, 31)
frame_pmp_dw9:
  .word FCSR_F, 0
