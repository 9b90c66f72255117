// First store of each size to words all over DTCM, from a random start state
// tb-seeds: 1 2 3 4
#include "timing.h"

  TEST_BEGIN

  // Every 0x200 bytes from 0x80100800 up to the stack area: a byte, a
  // halfword and a word store, each to a word never written before
  li s2, 0x80100800
  li s3, 0x80107800
  li a1, 0xa5
  li a2, 0x5a5a
  li a3, 0x12345678
1:
  sb a1, 1(s2)
  sh a2, 10(s2)
  sw a3, 16(s2)
  addi s2, s2, 0x200
  bltu s2, s3, 1b

  // Read back: the untouched bytes of each word are the initializer's zero
  li s2, 0x80100800
1:
  lw a0, 0(s2)
  CHECK_EQ a0, 0x0000a500, 2
  lw a0, 4(s2)
  CHECK_EQ a0, 0, 3
  lw a0, 8(s2)
  CHECK_EQ a0, 0x5a5a0000, 4
  lw a0, 16(s2)
  CHECK_REG a0, a3, 5
  addi s2, s2, 0x200
  bltu s2, s3, 1b

  // The last words below the stack and the first word of each macro row
  li s2, 0x80107fe0
  sb a1, 0(s2)
  lw a0, 0(s2)
  CHECK_EQ a0, 0xa5, 6
  li s2, 0x80104000
  sh a2, 6(s2)
  lw a0, 4(s2)
  CHECK_EQ a0, 0x5a5a0000, 7

  TEST_PASS
