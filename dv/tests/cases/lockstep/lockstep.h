// Shared pieces of the lockstep programs
#ifndef LOCKSTEP_H
#define LOCKSTEP_H

#include "ams_test.h"

// Count t0 down from n: a quiet window for a fault, in which only t0 and the
// loop branch are in flight
.macro LS_WAIT n
  li t0, \n
1:
  addi t0, t0, -1
  bnez t0, 1b
.endm

// Straight-line ALU work on a0 to a3, \count groups of four, so that fetch
// streams and every stage holds a live result
.macro LS_STREAM count
  .rept \count
  addi a0, a0, 1
  add a1, a1, a0
  xor a2, a2, a1
  slli a3, a2, 1
  .endr
.endm

// A little of everything for the longer runs: stores, loads, a multiply and
// a divide over a DTCM buffer, \rounds times. The buffer ends up holding
// 5 << i in word i.
.macro LS_WORK rounds, code
  li s4, \rounds
1:
  la s2, ls_buffer
  li t0, 0
  li t1, 5
2:
  sw t1, 0(s2)
  lw t2, 0(s2)
  add t1, t1, t2
  mul t3, t1, t2
  addi s2, s2, 4
  addi t0, t0, 1
  li t2, 16
  bltu t0, t2, 2b
  la s2, ls_buffer
  lw t2, 60(s2)
  CHECK_EQ t2, 163840, \code
  li t3, 3
  divu t4, t2, t3
  CHECK_EQ t4, 54613, \code + 1
  addi s4, s4, -1
  bnez s4, 1b
.endm

.macro LS_BUFFER
  .section .bss
  .balign 8
ls_buffer:
  .space 64
.endm

#endif
