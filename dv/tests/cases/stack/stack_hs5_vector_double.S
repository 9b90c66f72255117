// A double error in a vector word during a stacked entry: the entry turns
// into an instruction access fault in w+3, after the frame's first three
// doublewords are written and with x2, mscratch and FRAME put back, and a
// plain mret returns. From the thread in M-mode, from inside a stacked
// handler (so PFRAME takes FRAME), and from U-mode with the exchange undone.
// tb-args: +double=@bad_entries +irq=700:2:1,701:2:0,1400:1:1,1401:1:0,1500:2:1,1501:2:0,2200:2:1,2201:2:0
#include "stack.h"
#include "../pmp/pmp.h"

#define SEED_T 0x04000000
#define SEED_U 0x04800000
#define MARKER 0x5A5A5A5A
#define M_TOP 0x80107FF0

#define LOG_PHASE 0
#define LOG_H1 4

// Fault handler check of one phase: s6 the frame base, s7 the status
// word, s8 the register seed's ra value; s10 and s11 are scratch
.macro CHECK_PARTIAL_FRAME seed, code
  lw s10, FR_MEPC(s6)
  csrr s11, mepc
  CHECK_REG s10, s11, \code
  lw s10, FR_STATUS(s6)
  CHECK_REG s10, s7, \code + 1
  lw s10, FR_RA(s6)
  SCHECK s10, PATTERN(\seed, 1), \code + 2
  lw s10, FR_T0(s6)
  SCHECK s10, PATTERN(\seed, 5), \code + 2
  lw s10, FR_T1(s6)
  SCHECK s10, PATTERN(\seed, 6), \code + 2
  lw s10, FR_T2(s6)
  SCHECK s10, PATTERN(\seed, 7), \code + 2
  addi s10, s6, FR_A0
1:
  lw s11, 0(s10)
  li s8, MARKER
  beq s11, s8, 2f
  TEST_FAIL \code + 3
2:
  addi s10, s10, 4
  addi s11, s6, FRAME_BYTES
  bne s10, s11, 1b
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  la t0, fault_handler
  csrw mtvec, t0
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x530
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  mv s1, sp

  // From the thread
  addi t3, sp, -FRAME_BYTES
  FILL_WORDS t3, 20, MARKER
  MSTATUS_KNOWN
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
1:
  lw s3, LOG_PHASE(s2)
  beqz s3, 1b
  CHECK_FRAME_REGS SEED_T, 2
  CHECK_REG sp, s1, 3
  csrr s3, MSTACK
  SCHECK s3, MSTACK_EN, 4

  // From a stacked handler
  addi t3, sp, -2 * FRAME_BYTES
  FILL_WORDS t3, 20, MARKER
  MSTATUS_KNOWN
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
2:
  lw s3, LOG_H1(s2)
  beqz s3, 2b
  CHECK_FRAME_REGS SEED_T, 5
  CHECK_REG sp, s1, 6
  csrr s3, MSTACK
  SCHECK s3, MSTACK_EN, 7
  csrr s3, MIRQLEVEL
  SCHECK s3, 0, 8

  // From U-mode
  addi t3, sp, -FRAME_BYTES
  FILL_WORDS t3, 20, MARKER
  PMP_USER_MAP
  MSTATUS_KNOWN
  li t0, AMS_MSTATUS_MPIE
  csrs mstatus, t0
  csrw mscratch, sp
  la sp, user_top
  ENTER_USER user_code
user_code:
  FILL_FRAME_REGS SEED_U
3:
  j 3b

  // Source 1: a stacked handler that lets source 2 in, waiting in registers
  // that the frame leaves out
  .balign 8
handler_1:
  csrsi mstatus, AMS_MSTATUS_MIE
4:
  lw s4, LOG_PHASE(s2)
  li s5, 2
  bne s4, s5, 4b
  csrci mstatus, AMS_MSTATUS_MIE
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN | MSTACK_FRAME | MSTACK_PFRAME, 30
  csrr t0, MIRQLEVEL
  SCHECK t0, 0x33, 31
  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, 32
  li t0, 1
  sw t0, LOG_H1(s2)
  mret

  // The vector fault: the interrupted code keeps its x2
  .balign 4
fault_handler:
  csrr s10, mcause
  SCHECK s10, MCAUSE_FETCH_FAULT, 40
  csrr s10, mtval
  la s11, bad_entries
  CHECK_REG s10, s11, 41
  csrr s10, MIRQID
  SCHECK s10, 2, 42
  lw s3, LOG_PHASE(s2)
  li s10, 1
  beq s3, s10, phase_1
  li s10, 2
  beq s3, s10, phase_2

  CHECK_REG sp, s1, 43
  csrr s10, MSTACK
  SCHECK s10, MSTACK_EN, 44
  csrr s10, MIRQLEVEL
  SCHECK s10, 0x05, 45
  addi s6, s1, -FRAME_BYTES
  li s7, STATUS_WORD(1, PRIV_M, 0, 0, 0, 0, 0, PRIV_M)
  CHECK_PARTIAL_FRAME SEED_T, 46
  j phase_done

phase_1:
  addi s10, s1, -FRAME_BYTES
  CHECK_REG sp, s10, 50
  csrr s10, MSTACK
  SCHECK s10, MSTACK_EN | MSTACK_PFRAME, 51
  csrr s10, MIRQLEVEL
  SCHECK s10, 0x35, 52
  addi s6, s1, -2 * FRAME_BYTES
  li s7, STATUS_WORD(1, PRIV_M, 3, 0, 1, 0, 1, PRIV_M)
  CHECK_PARTIAL_FRAME SEED_T, 53
  j phase_done

phase_2:
  la s10, user_top
  CHECK_REG sp, s10, 60
  csrr s10, mscratch
  CHECK_REG s10, s1, 61
  csrr s10, MSTACK
  SCHECK s10, MSTACK_EN, 62
  csrr s10, MIRQLEVEL
  SCHECK s10, 0x05, 63
  csrr s10, mstatus
  li s11, AMS_MSTATUS_MPP
  and s10, s10, s11
  SCHECK s10, 0, 64
  addi s6, s1, -FRAME_BYTES
  li s7, STATUS_WORD(1, PRIV_U, 0, 0, 0, 0, 1, PRIV_U)
  CHECK_PARTIAL_FRAME SEED_U, 65
  CHECK_FRAME_REGS SEED_U, 66
  TEST_PASS

phase_done:
  addi s3, s3, 1
  sw s3, LOG_PHASE(s2)
  mret

  IRQ_UNEXPECTED

  // Source 2's entry shares its TCM word with source 3's only
  .balign 8
vectors:
  .word irq_unexpected, handler_1
bad_entries:
  .word irq_unexpected, irq_unexpected

  .section .data
  .balign 16
user_stack:
  .space 256
user_top:

  IRQ_LOG 2
