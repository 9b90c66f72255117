// Errors in frame words on a stacked mret, from frames built by hand with
// FRAME set by software. Corrected errors in DW0 and DW3 cost nothing and
// the return restores everything. A double error in DW0, DW4 or DW9 ends the
// reads with a load access fault at the mret, mtval the doubleword's
// address, and only the doublewords before it restored. DW5 of the DW4
// frame is still read after the error and has its single error corrected,
// and DW6 is never read.
// tb-args: +flip=@frame_ok_dw0:66,@frame_ok_dw3:5,@frame_bad4_dw5:40,@frame_bad4_dw6:10 +double=@frame_bad0_dw0,@frame_bad4_dw4,@frame_bad9_dw9
#include "stack.h"

#define SEED_F 0x06000000
#define SEED_PRE 0x06800000
#define FCSR_F 0x47
#define FCSR_PRE 0x12
#define FRAME_STATUS STATUS_WORD(0, PRIV_M, 0, 0, 0, 0, 0, PRIV_M)

#define LOG_COUNT 0
#define LOG_MSTACK 4
#define LOG_EPC 8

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

  // Corrected errors only
  MRET_FROM frame_ok, mret_ok
resume_never:
  TEST_FAIL 2
resume_ok:
  CHECK_FRAME_REGS SEED_F, 3
  la s10, frame_ok + FRAME_BYTES
  CHECK_REG sp, s10, 4
  csrr s10, CSR_FCSR
  SCHECK s10, FCSR_F, 5
  csrr s10, MSTACK
  SCHECK s10, MSTACK_EN, 6

  // Double errors: nothing restored from DW0 on
  MRET_FROM frame_bad0, mret_bad0
  CHECK_FAULT 0, frame_bad0, mret_bad0, 10
  CHECK_FRAME_REGS SEED_PRE, 17

  // DW1 to DW3 restored, DW4 on not
  MRET_FROM frame_bad4, mret_bad4
  CHECK_FAULT 4, frame_bad4, mret_bad4, 20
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

  // Every register restored, fcsr not, since it only comes at the commit
  MRET_FROM frame_bad9, mret_bad9
  CHECK_FAULT 9, frame_bad9, mret_bad9, 30
  CHECK_FRAME_REGS SEED_F, 37
  TEST_PASS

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
frame_ok:
frame_ok_dw0:
  .word resume_ok, FRAME_STATUS
frame_ok_dw1:
  .word PATTERN(SEED_F, 1), PATTERN(SEED_F, 5)
frame_ok_dw2:
  .word PATTERN(SEED_F, 6), PATTERN(SEED_F, 7)
frame_ok_dw3:
  .word PATTERN(SEED_F, 10), PATTERN(SEED_F, 11)
frame_ok_dw4:
  .word PATTERN(SEED_F, 12), PATTERN(SEED_F, 13)
frame_ok_dw5:
  .word PATTERN(SEED_F, 14), PATTERN(SEED_F, 15)
frame_ok_dw6:
  .word PATTERN(SEED_F, 16), PATTERN(SEED_F, 17)
frame_ok_dw7:
  .word PATTERN(SEED_F, 28), PATTERN(SEED_F, 29)
frame_ok_dw8:
  .word PATTERN(SEED_F, 30), PATTERN(SEED_F, 31)
frame_ok_dw9:
  .word FCSR_F, 0

  .balign 16
frame_bad0:
frame_bad0_dw0:
  .word resume_never, FRAME_STATUS
frame_bad0_dw1:
  .word PATTERN(SEED_F, 1), PATTERN(SEED_F, 5)
frame_bad0_dw2:
  .word PATTERN(SEED_F, 6), PATTERN(SEED_F, 7)
frame_bad0_dw3:
  .word PATTERN(SEED_F, 10), PATTERN(SEED_F, 11)
frame_bad0_dw4:
  .word PATTERN(SEED_F, 12), PATTERN(SEED_F, 13)
frame_bad0_dw5:
  .word PATTERN(SEED_F, 14), PATTERN(SEED_F, 15)
frame_bad0_dw6:
  .word PATTERN(SEED_F, 16), PATTERN(SEED_F, 17)
frame_bad0_dw7:
  .word PATTERN(SEED_F, 28), PATTERN(SEED_F, 29)
frame_bad0_dw8:
  .word PATTERN(SEED_F, 30), PATTERN(SEED_F, 31)
frame_bad0_dw9:
  .word FCSR_F, 0

  .balign 16
frame_bad4:
frame_bad4_dw0:
  .word resume_never, FRAME_STATUS
frame_bad4_dw1:
  .word PATTERN(SEED_F, 1), PATTERN(SEED_F, 5)
frame_bad4_dw2:
  .word PATTERN(SEED_F, 6), PATTERN(SEED_F, 7)
frame_bad4_dw3:
  .word PATTERN(SEED_F, 10), PATTERN(SEED_F, 11)
frame_bad4_dw4:
  .word PATTERN(SEED_F, 12), PATTERN(SEED_F, 13)
frame_bad4_dw5:
  .word PATTERN(SEED_F, 14), PATTERN(SEED_F, 15)
frame_bad4_dw6:
  .word PATTERN(SEED_F, 16), PATTERN(SEED_F, 17)
frame_bad4_dw7:
  .word PATTERN(SEED_F, 28), PATTERN(SEED_F, 29)
frame_bad4_dw8:
  .word PATTERN(SEED_F, 30), PATTERN(SEED_F, 31)
frame_bad4_dw9:
  .word FCSR_F, 0

  .balign 16
frame_bad9:
frame_bad9_dw0:
  .word resume_never, FRAME_STATUS
frame_bad9_dw1:
  .word PATTERN(SEED_F, 1), PATTERN(SEED_F, 5)
frame_bad9_dw2:
  .word PATTERN(SEED_F, 6), PATTERN(SEED_F, 7)
frame_bad9_dw3:
  .word PATTERN(SEED_F, 10), PATTERN(SEED_F, 11)
frame_bad9_dw4:
  .word PATTERN(SEED_F, 12), PATTERN(SEED_F, 13)
frame_bad9_dw5:
  .word PATTERN(SEED_F, 14), PATTERN(SEED_F, 15)
frame_bad9_dw6:
  .word PATTERN(SEED_F, 16), PATTERN(SEED_F, 17)
frame_bad9_dw7:
  .word PATTERN(SEED_F, 28), PATTERN(SEED_F, 29)
frame_bad9_dw8:
  .word PATTERN(SEED_F, 30), PATTERN(SEED_F, 31)
frame_bad9_dw9:
  .word FCSR_F, 0
