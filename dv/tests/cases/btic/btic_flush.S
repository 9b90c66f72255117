# Flushes and branches that must miss. fence.i and every store into ITCM
# clear the table, and a backward branch that resolves not taken leaves it
# alone, so a later taken branch to its target still misses.
#include "btic.h"

TEST_BEGIN
  li s10, 0
  la s4, btic_itcm_word
  la s5, btic_dtcm_word

  # warm loop, then fence.i: the call and the loop head miss again
  jal ra, loop_fn
  MISS_BEGIN
  jal ra, loop_fn
  MISS_END 0, 10
  fence.i
  MISS_BEGIN
  jal ra, loop_fn
  MISS_END 2, 11

  # a store into ITCM inside the loop flushes on every iteration. addi at
  # c0+1, sw c0+2 (it reads a3), fence c0+9 after the store's WB in c0+5,
  # bnez c0+10 misses, next addi c0+13: 12 cycles an iteration, and the last
  # bnez at c0+46 falls through, read at c0+51
  li a3, 4
  MISS_BEGIN
  TIME_BEGIN
1:
  addi a3, a3, -1
  sw a3, 0(s4)
  fence
  bnez a3, 1b
  TIME_END 51, 12
  MISS_END 3, 13

  # the same with a DTCM store and no fence: addi c0+1, sw c0+2 with bnez as
  # its partner, which misses once and then hits: 1 + 4 + 2 + 2 + 1 + 5
  li a3, 4
  MISS_BEGIN
  TIME_BEGIN
1:
  addi a3, a3, -1
  sw a3, 0(s5)
  bnez a3, 1b
  TIME_END 15, 14
  MISS_END 1, 15

  # a backward branch to a fresh target resolves not taken (beqz at c0+1,
  # next at c0+6), then a taken one to the same target misses (bnez c0+6,
  # addi and j c0+9), and j misses too, read at c0+12
  fence.i
  li a2, 1
  j 3f
2:
  addi a1, a1, 1
  j 4f
3:
  MISS_BEGIN
  TIME_BEGIN
  beqz a2, 2b
  bnez a2, 2b
4:
  TIME_END 12, 16
  MISS_END 2, 17

  # a jump beside an ITCM store: the store and the jump issue at c0+1, the
  # store's WB in c0+4 flushes the table and refetches the jump, which
  # issues at c0+8 after the frozen c0+3 and c0+4, misses, and its target
  # follows at c0+11
  MISS_BEGIN
  TIME_BEGIN
  sw zero, 0(s4)
  j 6f
6:
  TIME_END 11, 18
  MISS_END 1, 19
  CHECKS_DONE

loop_fn:
  li a3, 3
1:
  addi a3, a3, -1
  bnez a3, 1b
  ret

  .balign 8
btic_itcm_word:
  .word 0, 0

  .data
  .balign 8
btic_dtcm_word:
  .word 0, 0
