# Round-robin replacement. A chain of jumps runs three times from an outer
# loop. With 16 distinct targets (the jumps' and the loop head) the table
# holds them all, so only the first pass misses. With 17 the entry replaced
# is always the one needed next, and every taken transfer misses.
#include "btic.h"

# \count jumps in a row, each to the next instruction
.macro JUMP_CHAIN count
  .rept \count
  j 2f
2:
  .endr
.endm

TEST_BEGIN
  li s10, 0
  fence.i

  # 15 jumps: each misses in the first pass (3 cycles apart from c0+1 to
  # c0+43), addi c0+46, bnez c0+47 misses; the second pass runs from c0+50
  # at one transfer a cycle to bnez c0+66, the third from c0+67 to the
  # falling-through bnez at c0+83, read at c0+88
  li a3, 3
  MISS_BEGIN
  TIME_BEGIN
1:
  JUMP_CHAIN 15
  addi a3, a3, -1
  bnez a3, 1b
  TIME_END 88, 10
  MISS_END 16, 11

  # 16 jumps: every pass takes 16 misses 3 cycles apart, addi and the branch,
  # so the passes start at c0+1, c0+53 and c0+105, and the last bnez issues
  # at c0+154
  li a3, 3
  MISS_BEGIN
  TIME_BEGIN
1:
  JUMP_CHAIN 16
  addi a3, a3, -1
  bnez a3, 1b
  TIME_END 159, 12
  MISS_END 50, 13
  CHECKS_DONE
