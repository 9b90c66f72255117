# Loop targets at every halfword offset of a fetch packet, with a 16-bit and
# with a 32-bit first instruction (the 32-bit one at offset 6 spans two
# packets). Each loop runs three times: its first taken branch misses and its
# second hits. addi at c0+1, bnez c0+2 misses, addi c0+5, bnez c0+6 hits,
# addi c0+7, bnez c0+8 falls through, read at c0+13.
#include "btic.h"

.macro OFFSET_LOOP offset, wide, code
  li a3, 3
  MISS_BEGIN
  PLACE \offset, 4
  TIME_BEGIN
  .option push
  .if \wide
  .option norvc
  .endif
1:
  addi a3, a3, -1
  bnez a3, 1b
  .option pop
  TIME_END 13, \code
  MISS_END 1, \code + 1
.endm

# A forward jal to a target at the offset, twice through an outer loop, so
# the jal misses once and hits once: j at c0+1 misses, addi c0+4, bnez c0+5
# misses, j c0+8 hits, addi c0+9, bnez c0+10 falls through, read at c0+15
.macro OFFSET_JUMP offset, wide, code
  li a4, 2
  MISS_BEGIN
  TIME_BEGIN
1:
  j 2f
  PLACE \offset, 0
  .option push
  .if \wide
  .option norvc
  .endif
2:
  addi a4, a4, -1
  .option pop
  bnez a4, 1b
  TIME_END 15, \code
  MISS_END 2, \code + 1
.endm

TEST_BEGIN
  li s10, 0
  fence.i
  OFFSET_LOOP 0, 0, 10
  OFFSET_LOOP 2, 0, 12
  OFFSET_LOOP 4, 0, 14
  OFFSET_LOOP 6, 0, 16
  OFFSET_LOOP 0, 1, 20
  OFFSET_LOOP 2, 1, 22
  OFFSET_LOOP 4, 1, 24
  OFFSET_LOOP 6, 1, 26
  OFFSET_JUMP 0, 0, 30
  OFFSET_JUMP 2, 0, 32
  OFFSET_JUMP 4, 0, 34
  OFFSET_JUMP 6, 0, 36
  OFFSET_JUMP 0, 1, 40
  OFFSET_JUMP 2, 1, 42
  OFFSET_JUMP 4, 1, 44
  OFFSET_JUMP 6, 1, 46
  CHECKS_DONE
