# Loops longer than the 16 bytes a BTIC hit supplies, at every target offset,
# with a 32-bit first instruction and a 32-bit branch that may span the end of
# the supplied packets. The commit cycles are checked by the testbench; the
# program checks that each loop misses once.
#include "btic.h"

.macro SPAN_LOOP offset, fill, code
  li a3, 4
  MISS_BEGIN
  PLACE \offset, 0
1:
  .option push
  .option norvc
  addi a4, a4, 1
  .option pop
  .rept \fill
  c.addi a5, 1
  c.addi a6, 1
  .endr
  .option push
  .option norvc
  addi a3, a3, -1
  bgtz a3, 1b
  .option pop
  MISS_END 1, \code
.endm

.macro SPAN_SWEEP offset, code
  SPAN_LOOP \offset, 0, \code
  SPAN_LOOP \offset, 1, \code + 1
  SPAN_LOOP \offset, 2, \code + 2
  SPAN_LOOP \offset, 3, \code + 3
  SPAN_LOOP \offset, 4, \code + 4
.endm

# The same entered through a jalr to the code just ahead of the loop
.macro ENTRY_LOOP offset, code
  la s6, 2f
  MISS_BEGIN
  jalr zero, 0(s6)
  PLACE \offset, 0
  .option push
  .option norvc
2:
  lui a7, 0x96faf
  li a3, 4
1:
  sub a0, s3, t1
  addi a3, a3, -1
  bgtz a3, 1b
  .option pop
  MISS_END 1, \code
.endm

TEST_BEGIN
  li s10, 0
  fence.i
  SPAN_SWEEP 0, 10
  SPAN_SWEEP 2, 20
  SPAN_SWEEP 4, 30
  SPAN_SWEEP 6, 40
  ENTRY_LOOP 0, 50
  ENTRY_LOOP 2, 51
  ENTRY_LOOP 4, 52
  ENTRY_LOOP 6, 53
  CHECKS_DONE
