# M-mode under locked entries: refused loads, stores and fetches, a BTIC hit
# on code locked after it was cached, unlocked entries and lock priority
# tb-seeds: 1 2
#include "pmp.h"

#define LOCKED (PMP_PROBE + 0x1000)

.macro NO_NEW_TRAP code
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, ams_expected_traps, \code
.endm

.macro INIT_WORD offset
  li s0, LOCKED + \offset
  li t1, 0xC0DE0000 | \offset
  sw t1, 0(s0)
.endm

TEST_BEGIN
  TRAP_RECORD_ON
  INIT_WORD 0x00
  INIT_WORD 0x04
  INIT_WORD 0x08
  INIT_WORD 0x0C
  INIT_WORD 0x40
  INIT_WORD 0x7C
  INIT_WORD 0x80

  # cache a routine in the BTIC before its entry is locked
  li a0, 0
  jal ra, cached_code
  jal ra, cached_code
  CHECK_EQ a0, 2, 2

  # entry 0 locked read only, entry 1 locked without permissions, entry 2
  # without permissions but not locked, entry 3 locked without permissions
  # behind entry 2 on the same word, entries 4 and 5 a locked TOR region to
  # read, entry 6 locked code without execute, entry 7 the cached routine
  PMP_ADDR 0, (LOCKED + 0x00) >> 2
  PMP_CFG 0, PMP_L | PMP_NA4 | PMP_R
  PMP_ADDR 1, (LOCKED + 0x04) >> 2
  PMP_CFG 1, PMP_L | PMP_NA4
  PMP_ADDR 2, (LOCKED + 0x08) >> 2
  PMP_CFG 2, PMP_NA4
  PMP_ADDR 3, PMP_NAPOT_ADDR(LOCKED + 0x08, 8)
  PMP_CFG 3, PMP_L | PMP_NAPOT
  PMP_ADDR 4, (LOCKED + 0x40) >> 2
  PMP_ADDR 5, (LOCKED + 0x80) >> 2
  PMP_CFG 5, PMP_L | PMP_TOR | PMP_R
  PMP_ADDR_AT 6, locked_code, 0
  PMP_CFG 6, PMP_L | PMP_NAPOT | PMP_R
  PMP_ADDR_AT 7, cached_code, 0
  PMP_CFG 7, PMP_L | PMP_NAPOT | PMP_R

  # the locks hold: cfg and address writes are ignored, and the TOR entry
  # also keeps the address below it. Entry 2 is cleared and set again.
  csrw pmpcfg0, zero
  csrr a1, pmpcfg0
  CHECK_EQ a1, 0x98009091, 3
  PMP_CFG 2, PMP_NA4
  li t0, 0x12345678
  csrw pmpaddr4, t0
  csrr a1, pmpaddr4
  CHECK_EQ a1, (LOCKED + 0x40) >> 2, 4

  # locked read only word
  li s0, LOCKED
  lw a1, 0x00(s0)
  CHECK_EQ a1, 0xC0DE0000, 5
  li a2, 0x11223344
  sw a2, 0x00(s0)
  EXPECT_TRAP 7, LOCKED + 0x00, 6
  lw a1, 0x00(s0)
  CHECK_EQ a1, 0xC0DE0000, 7
  sb a2, 0x03(s0)
  EXPECT_TRAP 7, LOCKED + 0x03, 8

  # locked word without permissions
  li a1, 0x5A5A5A5A
  lh a1, 0x06(s0)
  EXPECT_TRAP 5, LOCKED + 0x06, 9
  CHECK_EQ a1, 0x5A5A5A5A, 10

  # the unlocked entry decides for its word, the locked one for the next
  sw a2, 0x08(s0)
  lw a1, 0x08(s0)
  CHECK_EQ a1, 0x11223344, 11
  NO_NEW_TRAP 12
  lw a1, 0x0C(s0)
  EXPECT_TRAP 5, LOCKED + 0x0C, 13

  # locked TOR region, bounds included and excluded
  lw a1, 0x40(s0)
  CHECK_EQ a1, 0xC0DE0040, 14
  lw a1, 0x7C(s0)
  CHECK_EQ a1, 0xC0DE007C, 15
  NO_NEW_TRAP 16
  sw a2, 0x7C(s0)
  EXPECT_TRAP 7, LOCKED + 0x7C, 17
  sw a2, 0x80(s0)
  lw a1, 0x80(s0)
  CHECK_EQ a1, 0x11223344, 18
  sw a2, 0x3C(s0)
  NO_NEW_TRAP 19

  # locked code without execute, fetched by a plain read
  li a0, 0
  TRAP_RESUME_AT back_locked
  jal ra, locked_code
back_locked:
  EXPECT_TRAP_AT 1, locked_code, locked_code, 20
  CHECK_EQ a0, 0, 21

  # the routine cached before its lock hits the BTIC and still faults
  TRAP_RESUME_AT back_cached
  jal ra, cached_code
back_cached:
  EXPECT_TRAP_AT 1, cached_code, cached_code, 22
  CHECK_EQ a0, 0, 23
  TEST_PASS

  .option push
  .option norvc
  .balign 8
locked_code:
  addi a0, a0, 1
  jalr x0, 0(ra)

  .balign 8
cached_code:
  addi a0, a0, 1
  jalr x0, 0(ra)
  .option pop
