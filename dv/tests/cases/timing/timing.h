// Helpers for the timing programs: mcycle stamps around the code under test
#ifndef TIMING_H
#define TIMING_H

#include "ams_test.h"

// Layout must stay exactly as written, so the linker may not shorten code
.option norelax

// The opening csrr issues alone in cycle c0 and reads c0 + 3, the closing one
// issues in c1 and reads c1 + 3, so the difference is the issue distance.
// Code between them starts issuing in c0 + 1 and the closing csrr never
// pairs with it.
.macro T_START
  csrr s0, mcycle
.endm

.macro T_CHECK expected, code
  csrr s1, mcycle
  sub s1, s1, s0
  CHECK_EQ s1, \expected, \code
.endm

// Padding for a transfer target: the next label lies \offset bytes into a
// fetch packet. The padding is never executed.
.macro TARGET_AT offset
  .balign 8
  .rept \offset / 2
  c.nop
  .endr
.endm

// Common registers: s2 a DTCM scratch buffer, s3 an ITCM scratch buffer
.macro T_SETUP
  la s2, t_dtcm_buffer
  la s3, t_itcm_buffer
.endm

// Scratch buffers. The ITCM one sits in the text section, away from code
// that runs.
.macro T_BUFFERS
  .section .text
  .balign 8
  .globl t_itcm_buffer
t_itcm_buffer:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444
  .word 0x55555555, 0x66666666, 0x77777777, 0x88888888
  .section .data
  .balign 8
  .globl t_dtcm_buffer
t_dtcm_buffer:
  .word 0x01010101, 0x02020202, 0x03030303, 0x04040404
  .word 0x05050505, 0x06060606, 0x07070707, 0x08080808
  .word 0x09090909, 0x0a0a0a0a, 0x0b0b0b0b, 0x0c0c0c0c
  .word 0x0d0d0d0d, 0x0e0e0e0e, 0x0f0f0f0f, 0x10101010
.endm

#endif
