// Thirty li of 32-bit constants from byte 0 and from byte 2 of a fetch packet,
// each a lui and an addi. At the default sizes the testbench checks the
// commit cycles.
#include "timing.h"

.macro LI_TEN base
  li a0, \base + 0x00010101
  li a1, \base + 0x00020202
  li a2, \base + 0x00030303
  li a3, \base + 0x00040404
  li a4, \base + 0x00050505
  li a5, \base + 0x00060606
  li a6, \base + 0x00070707
  li a7, \base + 0x00080808
  li s2, \base + 0x00090101
  li s3, \base + 0x000a0202
.endm

  TEST_BEGIN

  // From byte 0
  j 1f
  TARGET_AT 0
1:
  .option push
  .option norvc
  LI_TEN 0x12300000
  LI_TEN 0x45600000
  LI_TEN 0x78900000
  .option pop

  CHECK_EQ a0, 0x78910101, 0x10
  CHECK_EQ a7, 0x78980808, 0x11
  CHECK_EQ s3, 0x789a0202, 0x12

  // From byte 2
  j 2f
  TARGET_AT 2
2:
  .option push
  .option norvc
  LI_TEN 0x13500000
  LI_TEN 0x24600000
  LI_TEN 0x35700000
  .option pop

  CHECK_EQ a0, 0x35710101, 0x20
  CHECK_EQ a7, 0x35780808, 0x21
  CHECK_EQ s3, 0x357a0202, 0x22

  TEST_PASS
