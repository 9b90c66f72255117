// Issue groups: which pairs issue together and which split
// Source 5's line is high from cycle 10 on, so wfi finds a pending source.
// tb-args: +irq=10:5:1
#include "timing.h"

  TEST_BEGIN
  T_SETUP

  // Four independent ALU operations make two pairs
  T_START
  add a0, a1, a2
  add a3, a4, a5
  add a6, a7, t0
  add t1, t2, t3
  T_CHECK 3, 2

  // Slot B reads the register slot A writes
  T_START
  addi a0, a1, 1
  addi a2, a0, 1
  addi a3, a1, 1
  addi a4, a3, 1
  T_CHECK 4, 3

  // Slot B writes the register slot A writes
  T_START
  addi a0, a1, 1
  addi a0, a2, 1
  addi a3, a1, 1
  addi a4, a2, 1
  T_CHECK 4, 4

  // x0 as destination blocks nothing
  T_START
  add x0, a1, a2
  add a3, x0, a4
  add x0, a5, a6
  add a7, x0, t0
  T_CHECK 3, 5

  // At most one load or store in a pair
  T_START
  lw a0, 0(s2)
  lw a1, 4(s2)
  addi a2, a3, 1
  addi a4, a5, 1
  T_CHECK 4, 6

  T_START
  lw a0, 0(s2)
  sw a1, 8(s2)
  addi a2, a3, 1
  addi a4, a5, 1
  T_CHECK 4, 7

  // At most one multiply
  T_START
  mul a0, a1, a2
  mul a3, a4, a5
  addi a6, a7, 1
  addi t0, t1, 1
  T_CHECK 4, 8

  // At most one branch; forward branches that fall through cost nothing
  T_START
  bne zero, zero, alu_fail
  bne zero, zero, alu_fail
  addi a2, a3, 1
  addi a4, a5, 1
  T_CHECK 4, 9

  T_START
  addi a0, a1, 1
  bne zero, zero, alu_fail
  bne zero, zero, alu_fail
  addi a2, a3, 1
  T_CHECK 3, 10

  // A multiply and a load pair
  T_START
  mul a0, a1, a2
  lw a3, 0(s2)
  addi a4, a5, 1
  addi a6, a7, 1
  T_CHECK 3, 11

  // CSR instructions issue alone
  T_START
  addi a1, a2, 1
  csrr a0, mscratch
  addi a3, a4, 1
  T_CHECK 4, 12

  // fence issues alone
  T_START
  addi a1, a2, 1
  fence
  addi a3, a4, 1
  T_CHECK 4, 13

  // wfi issues alone. With source 5 enabled and pending (priority 0, so it
  // never requests) it commits in its own WB cycle c0 + 5 and redirects, so
  // the next addi issues in c0 + 9.
  li t0, 0x20
  csrw 0xBC0, t0
  T_START
  addi a1, a2, 1
  wfi
  addi a3, a4, 1
  T_CHECK 10, 14
  csrw 0xBC0, zero

  // A jal in slot B pairs with an ALU operation in slot A
  T_START
  addi a0, a1, 1
  jal zero, 1f
  TARGET_AT 0
1:
  T_CHECK 4, 15

  // Store data from slot A's result splits the pair
  T_START
  addi a0, a1, 1
  sw a0, 0(s2)
  T_CHECK 3, 16

  // Compressed forms pair like their base instructions
  T_START
  c.addi a0, 1
  c.mv a1, a2
  c.li a3, 5
  c.add a4, a5
  T_CHECK 3, 17

  // A lui or auipc result is ready for the next cycle
  T_START
  lui a0, 0x12345
  addi a1, a0, 1
  auipc a2, 0
  addi a3, a2, 1
  T_CHECK 4, 18

  TEST_PASS

alu_fail:
  TEST_FAIL 99

  T_BUFFERS
