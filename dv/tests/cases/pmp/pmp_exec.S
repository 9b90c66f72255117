# U-mode execute refused by the PMP, on targets that M-mode ran first so that
# they hit the BTIC, on targets fetched by a plain read, by the word within a
# packet, and for a 32-bit instruction whose upper half is refused
# tb-seeds: 1 2
#include "pmp.h"

// Run a test from U-mode and come back to M-mode at the next trap
.macro RUN_USER label
  TRAP_RESUME_AT 97f
  ENTER_USER \label
97:
.endm

.macro NO_NEW_TRAP code
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, ams_expected_traps, \code
.endm

TEST_BEGIN
  TRAP_RECORD_ON

  # code refused to U-mode: whole packets, one word, and the upper half of a
  # packet that a 32-bit instruction reaches into
  PMP_ADDR_AT 0, guard_whole, 0
  PMP_CFG 0, PMP_NAPOT | PMP_R
  PMP_ADDR_AT 1, guard_word_upper, 0
  PMP_CFG 1, PMP_NA4 | PMP_R
  PMP_ADDR_AT 2, guard_span_upper, 0
  PMP_CFG 2, PMP_NA4 | PMP_R
  PMP_ADDR_AT 3, guard_fall, 0
  PMP_CFG 3, PMP_NAPOT | PMP_R
  PMP_ADDR_AT 4, guard_new, 0
  PMP_CFG 4, PMP_NAPOT | PMP_R
  PMP_ADDR_AT 5, guard_jump, 0
  PMP_CFG 5, PMP_NAPOT | PMP_R
  PMP_ADDR_AT 6, guard_short_jump, 0
  PMP_CFG 6, PMP_NAPOT | PMP_R
  PMP_USER_MAP

  # M-mode runs every target twice, so each one is in the BTIC
  li a0, 0
  jal ra, guard_whole
  jal ra, guard_whole
  jal ra, guard_word
  jal ra, guard_word
  jal ra, guard_span
  jal ra, guard_span
  jal ra, open_code
  jal ra, open_code
  CHECK_EQ a0, 2 * (1 + 3 + 13 + 32), 2
  NO_NEW_TRAP 3

  # a hit on a refused target faults at the target
  li a0, 0
  RUN_USER user_whole
  EXPECT_TRAP_AT 1, guard_whole, guard_whole, 4
  CHECK_EQ a0, 0, 5

  # a hit whose first word may run and whose second word is refused
  li a0, 0
  RUN_USER user_word
  EXPECT_TRAP_AT 1, guard_word_upper, guard_word_upper, 6
  CHECK_EQ a0, 1, 7

  # a 32-bit instruction whose upper half lies in a refused word gives the
  # address of that half
  li a0, 0
  RUN_USER user_span
  EXPECT_TRAP_AT 1, guard_span_upper, guard_span_insn, 8
  CHECK_EQ a0, 1, 9

  # a hit on an open target runs in U-mode
  li a0, 0
  RUN_USER user_open
  EXPECT_TRAP_AT 8, 0, user_open_ecall, 10
  CHECK_EQ a0, 32, 11

  # plain reads: U-mode runs into a refused packet
  li a0, 0
  RUN_USER user_fall
  EXPECT_TRAP_AT 1, guard_fall, guard_fall, 12
  CHECK_EQ a0, 2, 13

  # a target that only U-mode has jumped to: the fill written then holds no
  # fault of its own, so M-mode runs it from the BTIC, and U-mode faults
  # there again
  li a0, 0
  RUN_USER user_new
  EXPECT_TRAP_AT 1, guard_new, guard_new, 14
  jal ra, guard_new
  jal ra, guard_new
  NO_NEW_TRAP 15
  CHECK_EQ a0, 10, 16
  RUN_USER user_new
  EXPECT_TRAP_AT 1, guard_new, guard_new, 17
  CHECK_EQ a0, 10, 18

  # refused jumps that fetch still predicts: they fault and nothing at their
  # targets runs
  li a0, 0
  RUN_USER user_jump
  EXPECT_TRAP_AT 1, guard_jump, guard_jump, 19
  CHECK_EQ a0, 1, 20
  li a0, 0
  RUN_USER user_short_jump
  EXPECT_TRAP_AT 1, guard_short_jump, guard_short_jump, 21
  CHECK_EQ a0, 1, 22
  TEST_PASS

  # U-mode callers
user_whole:
  jal ra, guard_whole
  TEST_FAIL 30
user_word:
  jal ra, guard_word
  TEST_FAIL 31
user_span:
  jal ra, guard_span
  TEST_FAIL 32
user_open:
  jal ra, open_code
user_open_ecall:
  ecall
user_new:
  jal ra, guard_new
  TEST_FAIL 33

  # Targets, each starting a packet
  .option push
  .option norvc
  .balign 8
guard_whole:
  addi a0, a0, 1
  jalr x0, 0(ra)

  .balign 8
guard_word:
  addi a0, a0, 1
guard_word_upper:
  addi a0, a0, 2
  jalr x0, 0(ra)

  .balign 8
guard_span:
  .option rvc
  c.addi a0, 1
  .option norvc
guard_span_insn:
  addi a0, a0, 4
  .option rvc
  c.addi a0, 8
  .option norvc
  jalr x0, 0(ra)
  .set guard_span_upper, guard_span + 4

  .balign 8
open_code:
  addi a0, a0, 16
  addi a0, a0, 16
  jalr x0, 0(ra)

  .balign 8
guard_new:
  addi a0, a0, 5
  jalr x0, 0(ra)

  # U-mode runs two words and falls into the refused packet
  .balign 8
user_fall:
  addi a0, a0, 1
  addi a0, a0, 1
guard_fall:
  addi a0, a0, 16
  addi a0, a0, 16
  TEST_FAIL 34

  .balign 8
user_jump:
  addi a0, a0, 1
  nop
guard_jump:
  jal x0, jump_target
  nop
jump_target:
  addi a0, a0, 16
  TEST_FAIL 35

  .balign 8
user_short_jump:
  addi a0, a0, 1
  nop
guard_short_jump:
  .option rvc
  c.j short_jump_target
  c.nop
  c.nop
  c.nop
  .option norvc
short_jump_target:
  addi a0, a0, 16
  TEST_FAIL 36
  .option pop
