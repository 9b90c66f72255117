// fence.i redirects from WB to the next instruction; fence costs its slot
#include "timing.h"

  TEST_BEGIN
  T_SETUP

  T_START
  fence.i
  T_CHECK 8, 2

  T_START
  fence
  T_CHECK 2, 3

  T_START
  fence
  addi a0, a1, 1
  addi a2, a3, 1
  T_CHECK 3, 4

  // Patch an instruction, then run it after fence.i
  la t0, patch_site
  li t1, 0x02a00513
  sw t1, 0(t0)
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  T_START
  fence.i
  T_CHECK 8, 5
  jal ra, patch_site
  CHECK_EQ a0, 42, 6

  // Patch again without a pause between the store and fence.i
  li t1, 0x06300513
  sw t1, 0(t0)
  fence.i
  jal ra, patch_site
  CHECK_EQ a0, 99, 7

  TEST_PASS

// Rewritten at run time: addi a0, zero, 42 and then 99
  .balign 8
patch_site:
  .option push
  .option norvc
  addi a0, zero, 1
  .option pop
  ret

  T_BUFFERS
