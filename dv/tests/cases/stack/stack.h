// Helpers for the stacking programs: mstack, the frame layout, register patterns
#ifndef STACK_H
#define STACK_H

#define MSTACK 0x7C9
#define MSTACK_EN 0x1
#define MSTACK_FRAME 0x2
#define MSTACK_PFRAME 0x4

#define CSR_FCSR 0x003
#define CSR_MTCMARB 0x7C8
#define MCAUSE_FETCH_FAULT 1
#define MCAUSE_LOAD_FAULT 5
#define MCAUSE_STORE_FAULT 7

// Frame offsets from the base, the new x2
#define FRAME_BYTES 80
#define FR_MEPC 0
#define FR_STATUS 4
#define FR_RA 8
#define FR_T0 12
#define FR_T1 16
#define FR_T2 20
#define FR_A0 24
#define FR_A1 28
#define FR_A2 32
#define FR_A3 36
#define FR_A4 40
#define FR_A5 44
#define FR_A6 48
#define FR_A7 52
#define FR_T3 56
#define FR_T4 60
#define FR_T5 64
#define FR_T6 68
#define FR_FCSR 72
#define FR_ZERO 76

// Status word of the frame
#define ST_MPIE(v) ((v) << 7)
#define ST_MPP(v) ((v) << 11)
#define ST_LEVEL(v) ((v) << 16)
#define ST_SAVED(v) ((v) << 20)
#define ST_FRAME(v) ((v) << 24)
#define ST_PFRAME(v) ((v) << 25)
#define ST_PMPIE(v) ((v) << 27)
#define ST_PMPP(v) ((v) << 28)
#define STATUS_WORD(mpie, mpp, level, saved, frame, pframe, pmpie, pmpp)                \
  (ST_MPIE(mpie) | ST_MPP(mpp) | ST_LEVEL(level) | ST_SAVED(saved) | ST_FRAME(frame) | \
   ST_PFRAME(pframe) | ST_PMPIE(pmpie) | ST_PMPP(pmpp))

#define PRIV_U 0
#define PRIV_M 3

// Value of register n in a pattern
#define PATTERN(seed, n) ((seed) + 0x01010101 * (n))

#ifdef __ASSEMBLER__

#include "../irq/irq.h"

// Known mstatus: M-mode previous privilege, MPIE and MIE clear
.macro MSTATUS_KNOWN
  li t0, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE | AMS_MSTATUS_MIE | AMS_MSTATUS_MPRV
  csrc mstatus, t0
  li t0, AMS_MSTATUS_MPP
  csrs mstatus, t0
.endm

// Every register of the frame set to its pattern value
.macro FILL_FRAME_REGS seed
  li ra, PATTERN(\seed, 1)
  li t0, PATTERN(\seed, 5)
  li t1, PATTERN(\seed, 6)
  li t2, PATTERN(\seed, 7)
  li a0, PATTERN(\seed, 10)
  li a1, PATTERN(\seed, 11)
  li a2, PATTERN(\seed, 12)
  li a3, PATTERN(\seed, 13)
  li a4, PATTERN(\seed, 14)
  li a5, PATTERN(\seed, 15)
  li a6, PATTERN(\seed, 16)
  li a7, PATTERN(\seed, 17)
  li t3, PATTERN(\seed, 28)
  li t4, PATTERN(\seed, 29)
  li t5, PATTERN(\seed, 30)
  li t6, PATTERN(\seed, 31)
.endm

// Fail with code unless reg holds value; only s11 is used
.macro SCHECK reg, value, code
  li s11, \value
  beq \reg, s11, 98f
  TEST_FAIL \code
98:
.endm

// The frame's registers still hold their pattern; s11 only
.macro CHECK_FRAME_REGS seed, code
  SCHECK ra, PATTERN(\seed, 1), \code
  SCHECK t0, PATTERN(\seed, 5), \code
  SCHECK t1, PATTERN(\seed, 6), \code
  SCHECK t2, PATTERN(\seed, 7), \code
  SCHECK a0, PATTERN(\seed, 10), \code
  SCHECK a1, PATTERN(\seed, 11), \code
  SCHECK a2, PATTERN(\seed, 12), \code
  SCHECK a3, PATTERN(\seed, 13), \code
  SCHECK a4, PATTERN(\seed, 14), \code
  SCHECK a5, PATTERN(\seed, 15), \code
  SCHECK a6, PATTERN(\seed, 16), \code
  SCHECK a7, PATTERN(\seed, 17), \code
  SCHECK t3, PATTERN(\seed, 28), \code
  SCHECK t4, PATTERN(\seed, 29), \code
  SCHECK t5, PATTERN(\seed, 30), \code
  SCHECK t6, PATTERN(\seed, 31), \code
.endm

// One frame word at base + offset against a value; t0 and t1 are used
.macro CHECK_WORD base, offset, value, code
  lw t0, \offset(\base)
  li t1, \value
  beq t0, t1, 98f
  TEST_FAIL \code
98:
.endm

// The sixteen register words of a frame against a pattern; t0 and t1 are used
.macro CHECK_FRAME_WORDS base, seed, code
  CHECK_WORD \base, FR_RA, PATTERN(\seed, 1), \code
  CHECK_WORD \base, FR_T0, PATTERN(\seed, 5), \code
  CHECK_WORD \base, FR_T1, PATTERN(\seed, 6), \code
  CHECK_WORD \base, FR_T2, PATTERN(\seed, 7), \code
  CHECK_WORD \base, FR_A0, PATTERN(\seed, 10), \code
  CHECK_WORD \base, FR_A1, PATTERN(\seed, 11), \code
  CHECK_WORD \base, FR_A2, PATTERN(\seed, 12), \code
  CHECK_WORD \base, FR_A3, PATTERN(\seed, 13), \code
  CHECK_WORD \base, FR_A4, PATTERN(\seed, 14), \code
  CHECK_WORD \base, FR_A5, PATTERN(\seed, 15), \code
  CHECK_WORD \base, FR_A6, PATTERN(\seed, 16), \code
  CHECK_WORD \base, FR_A7, PATTERN(\seed, 17), \code
  CHECK_WORD \base, FR_T3, PATTERN(\seed, 28), \code
  CHECK_WORD \base, FR_T4, PATTERN(\seed, 29), \code
  CHECK_WORD \base, FR_T5, PATTERN(\seed, 30), \code
  CHECK_WORD \base, FR_T6, PATTERN(\seed, 31), \code
.endm

// mepc word of a frame against the mepc CSR, and the zero word
.macro CHECK_FRAME_MEPC base, code
  lw t0, FR_MEPC(\base)
  csrr t1, mepc
  beq t0, t1, 98f
  TEST_FAIL \code
98:
  lw t0, FR_ZERO(\base)
  beqz t0, 97f
  TEST_FAIL \code
97:
.endm

// Fill count words from base with a marker; t0 to t2 are used
.macro FILL_WORDS base, count, value
  mv t0, \base
  li t1, \value
  li t2, \count
96:
  sw t1, 0(t0)
  addi t0, t0, 4
  addi t2, t2, -1
  bnez t2, 96b
.endm

#endif

#endif
