# Loops that miss the BTIC on their first taken branch and hit from then on.
# Expected cycle counts are worked out from the release rule (K = 2 for a
# miss, 0 for a hit, 4 for the final not-taken branch); comments give issue
# cycles relative to the opening mcycle read in c0.
#include "btic.h"

TEST_BEGIN
  li s10, 0
  fence.i

  # one packet: addi at c0+1, bnez c0+2 misses, then addi c0+5, 7, 9, 11 and
  # the final bnez at c0+12 falls through, read at c0+17
  li a3, 5
  MISS_BEGIN
  TIME_BEGIN
1:
  addi a3, a3, -1
  bnez a3, 1b
  TIME_END 17, 11
  MISS_END 1, 12

  # two packets of 32-bit code: each iteration issues in two cycles, a miss
  # adds 2, so 1 + 4 + 2 + 2 + 1 + 5
  .option push
  .option norvc
  li a3, 4
  MISS_BEGIN
  PLACE 0, 4
  TIME_BEGIN
1:
  addi a3, a3, -1
  addi a4, a4, 1
  addi a5, a5, 1
  bnez a3, 1b
  TIME_END 15, 13
  MISS_END 1, 14

  # three packets, so a hit is followed by fetch past the BTIC's 16 bytes:
  # 1 + 5 + 3 + 3 + 2 + 5
  li a3, 4
  MISS_BEGIN
  PLACE 0, 4
  TIME_BEGIN
1:
  addi a3, a3, -1
  addi a4, a4, 1
  addi a5, a5, 1
  addi a6, a6, 1
  addi a7, a7, 1
  bnez a3, 1b
  TIME_END 19, 15
  MISS_END 1, 16
  .option pop

  # a jal at the loop's target: j misses at c0+1, addi c0+4, bnez c0+5
  # misses, j c0+8 hits, addi c0+9, bnez c0+10, and from then on three
  # cycles an iteration until the last bnez at c0+16, read at c0+21
  li a3, 4
  MISS_BEGIN
  TIME_BEGIN
  j 2f
1:
  j 2f
2:
  addi a3, a3, -1
  bnez a3, 1b
  TIME_END 21, 17
  MISS_END 2, 18

  # the same as a function called twice: the call misses at c0+1, li and j
  # pair at c0+4, j misses, addi c0+7, bnez c0+8 misses, then three cycles an
  # iteration to the last bnez at c0+19, ret c0+24 and the read at c0+29
  MISS_BEGIN
  TIME_BEGIN
  jal ra, jal_loop
  TIME_END 29, 19
  MISS_END 3, 20

  # second call: every target hits, so the call at c0+1 is followed by li and
  # j at c0+2, and the last bnez issues at c0+13
  MISS_BEGIN
  TIME_BEGIN
  jal ra, jal_loop
  TIME_END 23, 21
  MISS_END 0, 22
  CHECKS_DONE

jal_loop:
  li a3, 4
  j 2f
1:
  j 2f
2:
  addi a3, a3, -1
  bnez a3, 1b
  ret
