// The slave port rewrites a function that the hart keeps calling, in strict
// mode. The call that meets the slot is fetched again and runs the new code.
// Two more writes land while the hart runs straight-line code and a loop.
// tb-args: +slot_phase=0 +dma_itcm_write=300:@patch_fn:@patch_new:1,700:@spare_word:@patch_new:1,1000:@spare_word:@patch_old:1
#include "ams_test.h"

.option norvc

  TEST_BEGIN
  // calls that return the old value until the new code arrives
  li s1, 0
  li s3, 200
1:
  jal ra, patch_fn
  li t0, 2
  beq a0, t0, 2f
  addi s1, s1, 1
  addi s3, s3, -1
  bnez s3, 1b
  TEST_FAIL 3
2:
  beqz s1, 3f
  jal ra, patch_fn
  CHECK_EQ a0, 2, 4

  // a straight run of ALU work and a loop while the other writes come
  li s4, 0
  li s5, 120
4:
  addi s4, s4, 3
  xori s4, s4, 5
  addi s5, s5, -1
  bnez s5, 4b
  li s5, 200
5:
  addi s4, s4, 1
  add s6, s4, s5
  sub s6, s6, s4
  addi s5, s5, -1
  bnez s5, 5b
  TEST_PASS
3:
  TEST_FAIL 5

  .balign 8
patch_fn:
  li a0, 1
  ret

  .balign 8
patch_new:
  li a0, 2
  ret

  .balign 8
patch_old:
  li a0, 1
  ret

  .balign 8
spare_word:
  .word 0, 0
