// Helpers for the peripheral programs: responder map, mcycle stamps, U-mode
#ifndef PERIPH_H
#define PERIPH_H

#include "ams_test.h"

// Layout must stay exactly as written, so the linker may not shorten code
.option norelax

// Responder map of the tb-args lines: memory at PERIPH_MEM, SLVERR at
// PERIPH_SLVERR, DECERR in a hole of the memory range and outside it
#define PERIPH_MEM 0x40000000
#define PERIPH_SLVERR 0x40001000
#define PERIPH_DECERR 0x40000F00
#define PERIPH_UNMAPPED 0x50000000

// The opening csrr issues alone in cycle c0 and reads c0 + 3, the closing one
// issues in c1 and reads c1 + 3, so the difference is the issue distance in
// real cycles, stalls included
.macro P_START
  csrr s0, mcycle
.endm

.macro P_CHECK expected, code
  csrr s11, mcycle
  sub s11, s11, s0
  CHECK_EQ s11, \expected, \code
.endm

// Common registers: s1 peripheral memory, s2 a DTCM scratch word, s3 the
// SLVERR range, s4 the DECERR hole, s5 unmapped peripheral space
.macro P_SETUP
  li s1, PERIPH_MEM
  la s2, p_scratch
  li s3, PERIPH_SLVERR
  li s4, PERIPH_DECERR
  li s5, PERIPH_UNMAPPED
.endm

.macro P_BUFFERS
  .section .data
  .balign 8
  .globl p_scratch
p_scratch:
  .word 0, 0, 0, 0
  .section .text
.endm

.macro ENTER_USER label
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  la t0, \label
  csrw mepc, t0
  mret
.endm

#endif
