// Runs of 32-bit addi that ID takes two a cycle, from byte 2 and byte 6 of a
// fetch packet. At the default sizes the testbench checks the commit cycles.
#include "timing.h"

.macro FIVE_ADDI
  .option push
  .option norvc
  addi a1, a1, 1
  addi a2, a2, 2
  addi a3, a3, 3
  addi a4, a4, 4
  addi a5, a5, 5
  .option pop
.endm

.macro EIGHT_ADDI
  .option push
  .option norvc
  addi a1, a1, 1
  addi a2, a2, 2
  addi a3, a3, 3
  addi a4, a4, 4
  addi a5, a5, 5
  addi a6, a6, 6
  addi a7, a7, 7
  addi t0, t0, 8
  .option pop
.endm

.macro CLEAR_EIGHT
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  li a6, 0
  li a7, 0
  li t0, 0
.endm

  TEST_BEGIN

  // Five from byte 2, entered by a jump
  j 1f
  TARGET_AT 2
1:
  FIVE_ADDI
  CHECK_EQ a1, 1, 0x10
  CHECK_EQ a5, 5, 0x11

  // The same five after a 16-bit instruction at byte 0
  j 2f
  TARGET_AT 0
2:
  c.addi a0, 1
  FIVE_ADDI
  CHECK_EQ a0, 1, 0x20
  CHECK_EQ a1, 2, 0x21
  CHECK_EQ a2, 4, 0x22
  CHECK_EQ a3, 6, 0x23
  CHECK_EQ a4, 8, 0x24
  CHECK_EQ a5, 10, 0x25

  // Sixteen from byte 2
  CLEAR_EIGHT
  j 3f
  TARGET_AT 2
3:
  EIGHT_ADDI
  EIGHT_ADDI
  CHECK_EQ a1, 2, 0x30
  CHECK_EQ a4, 8, 0x31
  CHECK_EQ t0, 16, 0x32

  // Eight from byte 6, the first spanning two packets
  CLEAR_EIGHT
  j 4f
  TARGET_AT 6
4:
  EIGHT_ADDI
  CHECK_EQ a1, 1, 0x40
  CHECK_EQ a7, 7, 0x41
  CHECK_EQ t0, 8, 0x42

  TEST_PASS
