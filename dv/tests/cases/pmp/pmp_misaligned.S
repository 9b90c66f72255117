# Misaligned loads and stores where the PMP refuses the word, in U-mode and in
# M-mode under a locked entry: each traps as misaligned, never as an access
# fault, and nothing is read or written
# tb-seeds: 1 2
#include "pmp.h"

#define LOCKED (PMP_PROBE + 0x800)

.macro LOAD_MISALIGNED insn, address, code
  li s0, \address
  li a1, 0x5A5A5A5A
  \insn a1, 0(s0)
  EXPECT_TRAP 4, \address, \code
  CHECK_EQ a1, 0x5A5A5A5A, \code
.endm

.macro STORE_MISALIGNED insn, address, code
  li s0, \address
  \insn a2, 0(s0)
  EXPECT_TRAP 6, \address, \code
.endm

TEST_BEGIN
  TRAP_RECORD_ON

  # probe words, written while every entry is off
  li s0, PMP_PROBE
  li t1, 0xC0DE0000
  sw t1, 0(s0)
  sw t1, 4(s0)
  li s0, LOCKED
  sw t1, 0(s0)
  sw t1, 4(s0)

  # U-mode reaches neither the probe words nor ITCM data; the locked entry
  # refuses M-mode as well
  PMP_ADDR 0, PMP_NAPOT_ADDR(LOCKED, 8)
  PMP_CFG 0, PMP_L | PMP_NAPOT
  PMP_USER_MAP

  li a2, 0x11223344
  ENTER_USER user_code
user_code:
  LOAD_MISALIGNED lw, PMP_PROBE + 0x002, 2
  LOAD_MISALIGNED lw, PMP_PROBE + 0x003, 3
  LOAD_MISALIGNED lh, PMP_PROBE + 0x001, 4
  LOAD_MISALIGNED lhu, PMP_PROBE + 0x007, 5
  STORE_MISALIGNED sw, PMP_PROBE + 0x001, 6
  STORE_MISALIGNED sh, PMP_PROBE + 0x003, 7
  la s0, itcm_words + 2
  li a1, 0x5A5A5A5A
  lw a1, 0(s0)
  EXPECT_TRAP_REG 4, s0, 8
  CHECK_EQ a1, 0x5A5A5A5A, 8
  la s0, itcm_words + 1
  sh a2, 0(s0)
  EXPECT_TRAP_REG 6, s0, 9
  TRAP_RESUME_AT user_done
user_ecall:
  ecall

user_done:
  EXPECT_TRAP_AT 8, 0, user_ecall, 10

  # M-mode under the locked entry
  LOAD_MISALIGNED lw, LOCKED + 0x002, 11
  LOAD_MISALIGNED lh, LOCKED + 0x005, 12
  STORE_MISALIGNED sw, LOCKED + 0x006, 13
  STORE_MISALIGNED sh, LOCKED + 0x001, 14

  # nothing was written: the probe words read back in M-mode, through the
  # unlocked entries only
  li s0, PMP_PROBE
  lw a1, 0(s0)
  CHECK_EQ a1, 0xC0DE0000, 15
  lw a1, 4(s0)
  CHECK_EQ a1, 0xC0DE0000, 16
  la s0, itcm_words
  lw a1, 0(s0)
  CHECK_EQ a1, 0x0BADC0DE, 17
  TEST_PASS

  .section .rodata
  .align 3
itcm_words:
  .word 0x0BADC0DE
  .word 0
