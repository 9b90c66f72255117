# U-mode loads and stores against NA4, TOR and NAPOT entries, allowed and refused
# tb-seeds: 1 2
#include "pmp.h"

.macro INIT_WORD offset
  li s0, PMP_PROBE + \offset
  li t1, 0xC0DE0000 | \offset
  sw t1, 0(s0)
.endm

// Fail unless no trap was taken since the last expected one
.macro NO_NEW_TRAP code
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, ams_expected_traps, \code
.endm

.macro LOAD_OK insn, offset, value, code
  li s0, PMP_PROBE + \offset
  \insn a1, 0(s0)
  NO_NEW_TRAP \code
  CHECK_EQ a1, \value, \code
.endm

// A refused load leaves its destination alone
.macro LOAD_REFUSED insn, offset, code
  li s0, PMP_PROBE + \offset
  li a1, 0x5A5A5A5A
  \insn a1, 0(s0)
  EXPECT_TRAP 5, PMP_PROBE + \offset, \code
  CHECK_EQ a1, 0x5A5A5A5A, \code
.endm

.macro STORE_OK insn, offset, code
  li s0, PMP_PROBE + \offset
  \insn a2, 0(s0)
  NO_NEW_TRAP \code
.endm

.macro STORE_REFUSED insn, offset, code
  li s0, PMP_PROBE + \offset
  \insn a2, 0(s0)
  EXPECT_TRAP 7, PMP_PROBE + \offset, \code
.endm

TEST_BEGIN
  TRAP_RECORD_ON

  # probe words, written while every entry is off
  INIT_WORD 0x000
  INIT_WORD 0x004
  INIT_WORD 0x008
  INIT_WORD 0x0FC
  INIT_WORD 0x100
  INIT_WORD 0x13C
  INIT_WORD 0x140
  INIT_WORD 0x1F4
  INIT_WORD 0x300
  INIT_WORD 0x308
  INIT_WORD 0x31C
  INIT_WORD 0x320
  INIT_WORD 0x400
  INIT_WORD 0x404
  INIT_WORD 0x7FC
  INIT_WORD 0xFFC
  INIT_WORD 0x1000

  # NA4: one word to read, one to read and write
  PMP_ADDR 0, (PMP_PROBE + 0x000) >> 2
  PMP_CFG 0, PMP_NA4 | PMP_R
  PMP_ADDR 1, (PMP_PROBE + 0x004) >> 2
  PMP_CFG 1, PMP_NA4 | PMP_R | PMP_W
  # TOR from 0x100 to 0x140, and an empty TOR with its base above its top
  PMP_ADDR 2, (PMP_PROBE + 0x100) >> 2
  PMP_ADDR 3, (PMP_PROBE + 0x140) >> 2
  PMP_CFG 3, PMP_TOR | PMP_R | PMP_W
  PMP_ADDR 4, (PMP_PROBE + 0x200) >> 2
  PMP_ADDR 5, (PMP_PROBE + 0x1F0) >> 2
  PMP_CFG 5, PMP_TOR | PMP_R | PMP_W
  # NAPOT of 32 bytes to read; the 8-byte entry inside it comes later and
  # is never used
  PMP_ADDR 6, PMP_NAPOT_ADDR(PMP_PROBE + 0x300, 32)
  PMP_CFG 6, PMP_NAPOT | PMP_R
  PMP_ADDR 7, PMP_NAPOT_ADDR(PMP_PROBE + 0x308, 8)
  PMP_CFG 7, PMP_NAPOT
  # a word without permissions in front of a 64-byte region
  PMP_ADDR 8, (PMP_PROBE + 0x400) >> 2
  PMP_CFG 8, PMP_NA4
  PMP_ADDR 9, PMP_NAPOT_ADDR(PMP_PROBE + 0x400, 64)
  PMP_CFG 9, PMP_NAPOT | PMP_R | PMP_W
  # 2 KiB NAPOT
  PMP_ADDR 10, PMP_NAPOT_ADDR(PMP_PROBE + 0x800, 0x800)
  PMP_CFG 10, PMP_NAPOT | PMP_R | PMP_W
  PMP_USER_MAP

  li a2, 0x11223344
  ENTER_USER user_code
user_code:
  LOAD_OK lw, 0x000, 0xC0DE0000, 2
  LOAD_OK lh, 0x002, 0xFFFFC0DE, 3
  STORE_REFUSED sw, 0x000, 4
  STORE_OK sb, 0x007, 5
  LOAD_OK lw, 0x004, 0x44DE0004, 6
  LOAD_REFUSED lw, 0x008, 7
  LOAD_REFUSED lw, 0x0FC, 8
  LOAD_OK lw, 0x100, 0xC0DE0100, 9
  STORE_OK sh, 0x13E, 10
  LOAD_OK lw, 0x13C, 0x3344013C, 11
  LOAD_REFUSED lw, 0x140, 12
  LOAD_REFUSED lw, 0x1F4, 13
  STORE_REFUSED sw, 0x200, 14
  LOAD_OK lbu, 0x31F, 0xC0, 15
  STORE_REFUSED sb, 0x300, 16
  LOAD_OK lw, 0x308, 0xC0DE0308, 17
  LOAD_REFUSED lw, 0x320, 18
  LOAD_REFUSED lw, 0x400, 19
  STORE_OK sw, 0x404, 20
  LOAD_OK lw, 0x404, 0x11223344, 21
  STORE_OK sw, 0xFFC, 22
  LOAD_REFUSED lhu, 0x7FC, 23
  LOAD_REFUSED lw, 0x1000, 24


  # ITCM is execute only for U-mode: a load and a store there are refused
  la s0, itcm_word
  lw a1, 0(s0)
  EXPECT_TRAP_REG 5, s0, 26
  sw a2, 0(s0)
  EXPECT_TRAP_REG 7, s0, 27
  TRAP_RESUME_AT user_done
user_ecall:
  ecall

user_done:
  EXPECT_TRAP_AT 8, 0, user_ecall, 40

  # refused stores wrote nothing, allowed ones did
  li s0, PMP_PROBE
  lw a1, 0x000(s0)
  CHECK_EQ a1, 0xC0DE0000, 41
  lw a1, 0x300(s0)
  CHECK_EQ a1, 0xC0DE0300, 42
  li s0, PMP_PROBE + 0x1000
  lw a1, -4(s0)
  CHECK_EQ a1, 0x11223344, 43
  la s0, itcm_word
  lw a1, 0(s0)
  CHECK_EQ a1, 0x0BADC0DE, 44

  # M-mode goes through entries without permissions that are not locked
  li s0, PMP_PROBE
  lw a1, 0x008(s0)
  CHECK_EQ a1, 0xC0DE0008, 45
  sw a2, 0x400(s0)
  lw a1, 0x400(s0)
  CHECK_EQ a1, 0x11223344, 46
  NO_NEW_TRAP 47
  TEST_PASS

  .section .rodata
  .align 3
itcm_word:
  .word 0x0BADC0DE
  .word 0
