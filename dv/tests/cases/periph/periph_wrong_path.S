// Peripheral accesses on a path that does not commit never go out: behind
// a mispredicted branch, a jalr, a trap, and a faulting peripheral load. The
// testbench fails on any bus access the model does not predict, and the
// words stay zero.
// tb-args: +periph_mem=40000000:40000fff +periph_slverr=40001000:400010ff +periph_latency=4
#include "periph.h"

  TEST_BEGIN
  TRAP_RECORD_ON
  P_SETUP
  li a1, 0x7777

  // Forward taken branch, predicted not taken
  beq zero, zero, 1f
  sw a1, 0x300(s1)
  lw a0, 0x304(s1)
1:
  // Backward branch that falls through, predicted taken
  li t0, 1
2:
  addi t0, t0, -1
  bnez t0, 2b
  // jalr over two stores
  la t1, 3f
  jr t1
  sw a1, 0x308(s1)
  sb a1, 0x30c(s1)
3:
  // ecall, with the handler resuming past the stores
  TRAP_RESUME_AT 4f
  ecall
  sw a1, 0x310(s1)
  sh a1, 0x314(s1)
4:
  EXPECT_TRAP 11, 0, 2
  // A faulting peripheral load, and a store right behind it
  TRAP_RESUME_AT 5f
  lw a0, 0(s3)
  sw a1, 0x318(s1)
5:
  EXPECT_TRAP 5, PERIPH_SLVERR, 3
  // Illegal instruction
  TRAP_RESUME_AT 6f
  .word 0
  sw a1, 0x31c(s1)
6:
  EXPECT_TRAP 2, 0, 4

  // Nothing was written
  li t0, 0
  li a0, 0
  addi t2, s1, 0x300
7:
  lw t3, 0(t2)
  or a0, a0, t3
  addi t0, t0, 1
  addi t2, t2, 4
  li t3, 8
  bne t0, t3, 7b
  CHECK_EQ a0, 0, 5
  TEST_PASS

  P_BUFFERS
