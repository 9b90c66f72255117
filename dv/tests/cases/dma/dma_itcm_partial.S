// Partial-strobe slave writes into ITCM while the hart runs. Each beat reads
// its word in one slot, which freezes the hart and flushes nothing, and
// writes it in the next, which flushes the BTIC and refetches. The writes
// flip the returned value of a function the hart keeps calling, one goes to
// a word with a double error and is refused after its read, and a last burst
// of two beats ends the run. The first half runs in strict mode, the second
// in slot mode.
// tb-args: +slot_phase=random +double=@bad_word +dma_itcm_write=250:@patch_fn:@patch_new:1:0f,347:@patch_fn:@patch_old:1:0f,444:@patch_fn:@patch_new:1:0f,541:@patch_fn:@patch_old:1:0f,638:@patch_fn:@patch_new:1:0f,735:@patch_fn:@patch_old:1:0f,900:@bad_word:@patch_new:1:f0,1100:@patch_fn:@patch_new:1:0f,1197:@patch_fn:@patch_old:1:0f,1294:@patch_fn:@patch_new:1:0f,1391:@patch_fn:@patch_old:1:0f,1488:@patch_fn:@patch_new:1:0f,1585:@patch_fn:@patch_old:1:0f,1750:@spare_word:@patch_new:2:3c
// tb-seeds: 1 2 3 4
#include "ams_test.h"

.option norvc

#define CSR_MTCMARB 0x7C8

// Call the function until it has returned each value at least once
.macro CALLS count
  li s3, \count
1:
  jal ra, patch_fn
  add s4, s4, a0
  addi s3, s3, -1
  bnez s3, 1b
.endm

  TEST_BEGIN
  li s4, 0
  CALLS 100
  li t0, 1
  csrw CSR_MTCMARB, t0
  CALLS 120
  csrw CSR_MTCMARB, zero

  // every call returned 1 or 2, and both were seen
  li t0, 220
  bltu s4, t0, 2f
  li t0, 440
  bgeu s4, t0, 2f
  TEST_PASS
2:
  TEST_FAIL 2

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
bad_word:
  .word 0, 0
spare_word:
  .word 0, 0, 0, 0
