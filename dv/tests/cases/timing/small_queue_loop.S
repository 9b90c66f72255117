// A three-instruction loop of 32-bit instructions whose head lies at byte 6
// of a fetch packet, so the head spans two packets, run five times. It is
// entered once by a jump and once by falling through from byte 0. At the
// default sizes the testbench checks the commit cycles.
#include "timing.h"

.macro LOOP_AT_6
  li s11, 5
  j 1f
  TARGET_AT 6
1:
  .option push
  .option norvc
  addi a0, a0, 3
  addi s11, s11, -1
  bne s11, x0, 1b
  .option pop
.endm

  TEST_BEGIN

  // Entered by a jump
  li a0, 0
  LOOP_AT_6
  CHECK_EQ a0, 15, 0x10
  CHECK_EQ s11, 0, 0x11

  // Entered by falling through to byte 6 from byte 0
  j 3f
  TARGET_AT 0
3:
  .option push
  .option norvc
  li s11, 5
  .option pop
  c.nop
2:
  .option push
  .option norvc
  addi a0, a0, 3
  addi s11, s11, -1
  bne s11, x0, 2b
  .option pop
  CHECK_EQ a0, 30, 0x20
  CHECK_EQ s11, 0, 0x21

  TEST_PASS
