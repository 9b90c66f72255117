// Use latencies: ALU 0, load 1, multiply 2, CSR read 2, link 0
#include "timing.h"

  TEST_BEGIN
  T_SETUP
  sw s2, 0(s2)

  // ALU result used in the next cycle
  T_START
  addi a0, a1, 1
  addi a2, a0, 1
  T_CHECK 3, 2

  // Load result: one cycle between load and use
  T_START
  lw a0, 4(s2)
  addi a2, a0, 1
  T_CHECK 4, 3

  // The gap can hold independent work
  T_START
  lw a0, 4(s2)
  addi a3, a4, 1
  addi a5, a6, 1
  addi a2, a0, 1
  T_CHECK 4, 4

  // Store data is read in EX like any operand
  T_START
  lw a0, 4(s2)
  sw a0, 16(s2)
  T_CHECK 4, 5

  // Load feeding an address
  T_START
  lw a0, 0(s2)
  lw a1, 8(a0)
  T_CHECK 4, 6

  // Multiply result: two cycles between multiply and use
  T_START
  mul a0, a1, a2
  addi a3, a0, 1
  T_CHECK 5, 7

  T_START
  mul a0, a1, a2
  mul a3, a0, a0
  T_CHECK 5, 8

  T_START
  mulhu a0, a1, a2
  sw a0, 20(s2)
  T_CHECK 5, 9

  // CSR read result: two cycles between the CSR instruction and the use
  T_START
  csrr a0, mscratch
  addi a1, a0, 1
  T_CHECK 5, 10

  // jal link is ready at once
  T_START
  jal ra, 1f
  TARGET_AT 0
1:
  addi a0, ra, 1
  T_CHECK 5, 11

  // Multiply, then independent work, then the use
  T_START
  mulh a0, a1, a2
  addi a3, a4, 1
  addi a5, a6, 1
  addi a7, t0, 1
  addi t1, a0, 1
  T_CHECK 5, 12

  // Check a load value that went through the bypass
  li t0, 0x5a5a1234
  sw t0, 24(s2)
  lw a0, 24(s2)
  addi a1, a0, 1
  li t1, 0x5a5a1235
  CHECK_REG a1, t1, 13

  TEST_PASS

  T_BUFFERS
