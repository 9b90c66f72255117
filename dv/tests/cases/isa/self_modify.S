# Code written into ITCM by stores runs after fence.i
#include "ams_test.h"

TEST_BEGIN
  la s0, patch_site

  # replace "li a0, 1" by "li a0, 2" (32-bit addi) and run it
  li t0, 0x00200513
  sw t0, 0(s0)
  fence.i
  jal ra, patch_site
  CHECK_EQ a0, 2, 2

  # now a compressed "li a0, 5" and a c.nop in the same word
  li t0, 0x00014515
  sw t0, 0(s0)
  fence.i
  jal ra, patch_site
  CHECK_EQ a0, 5, 3

  # halfword patch of the upper half only
  li t0, 0x4525
  sh t0, 2(s0)
  fence.i
  jal ra, patch_site
  CHECK_EQ a0, 9, 4
  TEST_PASS

  .align 3
  .option push
  .option norvc
patch_site:
  addi a0, zero, 1
  ret
  .option pop
