# Slot mode: in every cycle where the slot counter reads 15 the whole hart
# stands still while mcycle counts on. Any 15 consecutive hart cycles then
# hold exactly one slot cycle, whatever the counter's phase, so a stretch of
# 15 issue cycles reads as 16 in mcycle.
# tb-args: +slot_phase=random
# tb-seeds: 1 2 3 4
#include "ams_test.h"

#define CSR_MTCMARB 0x7C8
#define CSR_MSLOTCNT 0xFC0

.macro TIME_BEGIN
  csrr s0, mcycle
.endm

.macro TIME_END expected, code
  csrr s1, mcycle
  sub s1, s1, s0
  CHECK_EQ s1, \expected, \code
.endm

# \count dependent adds, one an issue cycle
.macro CHAIN count
  .rept \count
  addi a0, a0, 1
  .endr
.endm

# Four iterations of a one-packet loop: addi c0+1, bnez c0+2 misses, addi
# c0+5, 7 and 9 with hits between, the last bnez at c0+10 falls through and
# the read comes at c0+15
.macro LOOP4 code
  li a3, 4
  TIME_BEGIN
1:
  addi a3, a3, -1
  bnez a3, 1b
  TIME_END expected_loop, \code
.endm

TEST_BEGIN
  # strict mode: the adds issue in c0+1 to c0+14, read at c0+15
  TIME_BEGIN
  CHAIN 14
  TIME_END 15, 10
  .set expected_loop, 15
  LOOP4 11

  # slot mode from the cycle after the write
  li t0, 1
  csrw CSR_MTCMARB, t0
  csrr t1, CSR_MTCMARB
  CHECK_EQ t1, 1, 12
  TIME_BEGIN
  CHAIN 14
  TIME_END 16, 13
  TIME_BEGIN
  CHAIN 29
  TIME_END 32, 14
  .set expected_loop, 16
  LOOP4 15

  # a CSR instruction never commits in a slot cycle, so mslotcnt never reads
  # 15 in slot mode
  li a4, 32
  li a5, 15
2:
  csrr a6, CSR_MSLOTCNT
  bne a6, a5, 3f
  TEST_FAIL 16
3:
  addi a4, a4, -1
  bnez a4, 2b

  # back to strict mode
  csrw CSR_MTCMARB, zero
  TIME_BEGIN
  CHAIN 14
  TIME_END 15, 17
  .set expected_loop, 15
  LOOP4 18
  TEST_PASS
