# Every one of the 16 entries decides an access of its own. Entries 0 to 14
# cover one probe word each (NA4, entry 12 TOR from the word of entry 11),
# and entry 15 is a NAPOT over all 16 words that allows reads and writes, so
# only word 15 takes its permissions from it. Every entry is locked, so the
# checks apply in M-mode.
# tb-seeds: 1 2
#include "pmp.h"

#define WORD(i) (PMP_PROBE + 4 * (i))
#define LOCK_NA4 (PMP_L | PMP_NA4)

.macro NO_NEW_TRAP code
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, ams_expected_traps, \code
.endm

# Load and store word i: a refused load leaves a1 alone, an allowed store
# reads back when the entry also allows reads
.macro PROBE i, read, write
  li s0, WORD(\i)
  li a1, 0x5A5A5A5A
  lw a1, 0(s0)
  .if \read
  NO_NEW_TRAP 10 + \i
  CHECK_EQ a1, 0xC0DE0000 | \i, 10 + \i
  .else
  EXPECT_TRAP 5, WORD(\i), 10 + \i
  CHECK_EQ a1, 0x5A5A5A5A, 10 + \i
  .endif
  li a2, 0x600D0000 | \i
  sw a2, 0(s0)
  .if \write
  NO_NEW_TRAP 30 + \i
  .if \read
  lw a1, 0(s0)
  CHECK_EQ a1, 0x600D0000 | \i, 30 + \i
  .endif
  .else
  EXPECT_TRAP 7, WORD(\i), 30 + \i
  .endif
.endm

TEST_BEGIN
  TRAP_RECORD_ON

  # probe words, written while every entry is off
  li s0, WORD(0)
  li t1, 0xC0DE0000
  li t2, 16
1:
  sw t1, 0(s0)
  addi s0, s0, 4
  addi t1, t1, 1
  addi t2, t2, -1
  bnez t2, 1b

  # addresses first, since a locked TOR entry also locks the address below
  .irp i, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 14
  PMP_ADDR \i, WORD(\i) >> 2
  .endr
  PMP_ADDR 12, (WORD(12) + 4) >> 2
  PMP_ADDR 15, PMP_NAPOT_ADDR(PMP_PROBE, 64)

  PMP_CFG 0, LOCK_NA4 | PMP_R
  PMP_CFG 1, LOCK_NA4
  PMP_CFG 2, LOCK_NA4 | PMP_R | PMP_W
  PMP_CFG 3, LOCK_NA4 | PMP_X
  PMP_CFG 4, LOCK_NA4 | PMP_R
  PMP_CFG 5, LOCK_NA4 | PMP_R | PMP_W
  PMP_CFG 6, LOCK_NA4
  PMP_CFG 7, LOCK_NA4 | PMP_R | PMP_X
  PMP_CFG 8, LOCK_NA4 | PMP_R | PMP_W
  PMP_CFG 9, LOCK_NA4
  PMP_CFG 10, LOCK_NA4 | PMP_R
  PMP_CFG 11, LOCK_NA4 | PMP_R | PMP_W
  PMP_CFG 12, PMP_L | PMP_TOR | PMP_R
  PMP_CFG 13, LOCK_NA4
  PMP_CFG 14, LOCK_NA4 | PMP_R | PMP_W
  PMP_CFG 15, PMP_L | PMP_NAPOT | PMP_R | PMP_W

  PROBE 0, 1, 0
  PROBE 1, 0, 0
  PROBE 2, 1, 1
  PROBE 3, 0, 0
  PROBE 4, 1, 0
  PROBE 5, 1, 1
  PROBE 6, 0, 0
  PROBE 7, 1, 0
  PROBE 8, 1, 1
  PROBE 9, 0, 0
  PROBE 10, 1, 0
  PROBE 11, 1, 1
  PROBE 12, 1, 0
  PROBE 13, 0, 0
  PROBE 14, 1, 1
  PROBE 15, 1, 1

  # the word past the NAPOT region matches nothing, so M-mode may write it
  li s0, WORD(16)
  li a2, 0x600D0010
  sw a2, 0(s0)
  lw a1, 0(s0)
  NO_NEW_TRAP 50
  CHECK_EQ a1, 0x600D0010, 51

  # locked entries ignore writes
  csrw pmpcfg2, zero
  csrr a1, pmpcfg2
  li t0, (LOCK_NA4 | PMP_R | PMP_W) | LOCK_NA4 << 8 | (LOCK_NA4 | PMP_R) << 16 | (LOCK_NA4 | PMP_R | PMP_W) << 24
  CHECK_REG a1, t0, 52
  csrw pmpaddr11, zero
  csrr a1, pmpaddr11
  CHECK_EQ a1, WORD(11) >> 2, 53
  TEST_PASS
