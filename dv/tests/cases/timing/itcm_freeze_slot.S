// ITCM loads and stores next to jumps in slot mode. A delay loop of 0 to 15
// turns moves every iteration to a new slot phase, so slots fall on the
// cycles around each data access and each jump's first read. The model
// checks every commit, and the fetch checker every cycle of the aligner.
// tb-args: +slot_phase=random
// tb-seeds: 1 2 3 4
#include "timing.h"

#define CSR_MTCMARB 0x7C8

  TEST_BEGIN
  T_SETUP
  li t0, 1
  csrw CSR_MTCMARB, t0

  // Jumps that miss: fence.i empties the BTIC in every iteration
  li t1, 48
1:
  fence.i
  andi t2, t1, 15
2:
  addi t2, t2, -1
  bgez t2, 2b
  lw a3, 0(s3)
  nop
  jal zero, 3f
  TARGET_AT 6
3:
  lw a4, 4(s3)
  jal zero, 4f
  TARGET_AT 2
4:
  sw a3, 28(s3)
  addi t1, t1, -1
  bnez t1, 1b

  // The same jumps hitting the BTIC
  li t1, 48
1:
  andi t2, t1, 15
2:
  addi t2, t2, -1
  bgez t2, 2b
  lw a3, 0(s3)
  nop
  jal zero, 3f
  TARGET_AT 4
3:
  lw a4, 4(s3)
  jal zero, 4f
  TARGET_AT 0
4:
  lw a5, 8(s3)
  add a6, a4, a5
  addi t1, t1, -1
  bnez t1, 1b

  csrw CSR_MTCMARB, zero
  CHECK_EQ a6, 0x55555555, 2
  TEST_PASS

  T_BUFFERS
