// Traps and mret redirect from WB: the next stream starts four cycles later
#include "timing.h"

// Each case loads the expected handler delta (s4), mcause (s5), mtval (s6),
// the resume address (s7) and a failure code (s8). The handler checks them,
// then measures its own mret.
.macro TRAP_EXPECT delta, cause, code
  li s4, \delta
  li s5, \cause
  li s8, \code
.endm

  TEST_BEGIN
  T_SETUP
  la t0, trap_handler
  csrw mtvec, t0

  // ecall
  la s7, 1f
  li s6, 0
  TRAP_EXPECT 8, 11, 0x10
  T_START
  ecall
  TEST_FAIL 0x13
  TARGET_AT 0
1:
  T_CHECK 8, 0x14

  // ebreak, both sizes
  la s7, 1f
  la s6, 2f
  TRAP_EXPECT 8, 3, 0x20
  T_START
2:
  ebreak
  TEST_FAIL 0x23
  TARGET_AT 2
1:
  T_CHECK 8, 0x24

  la s7, 1f
  la s6, 2f
  TRAP_EXPECT 8, 3, 0x30
  T_START
2:
  c.ebreak
  TEST_FAIL 0x33
  TARGET_AT 6
1:
  T_CHECK 8, 0x34

  // Illegal instruction: custom-0 opcode, and a write to a read-only CSR
  la s7, 1f
  li s6, 0x0000000b
  TRAP_EXPECT 8, 2, 0x40
  T_START
  .word 0x0000000b
  TEST_FAIL 0x43
  TARGET_AT 4
1:
  T_CHECK 8, 0x44

  la s7, 1f
  li s6, 0xc0001073
  TRAP_EXPECT 8, 2, 0x50
  T_START
  .word 0xc0001073
  TEST_FAIL 0x53
  TARGET_AT 0
1:
  T_CHECK 8, 0x54

  // Misaligned load in slot B: the older ALU operation commits
  li a0, 5
  la s7, 1f
  addi s6, s2, 1
  TRAP_EXPECT 8, 4, 0x60
  T_START
  addi a0, a0, 1
  lw a1, 1(s2)
  TEST_FAIL 0x63
  TARGET_AT 0
1:
  T_CHECK 8, 0x64
  CHECK_EQ a0, 6, 0x65

  // Misaligned load in slot A: the younger ALU operation is flushed
  li a0, 5
  la s7, 1f
  addi s6, s2, 2
  TRAP_EXPECT 8, 4, 0x70
  T_START
  lw a1, 2(s2)
  addi a0, a0, 1
  TEST_FAIL 0x73
  TARGET_AT 0
1:
  T_CHECK 8, 0x74
  CHECK_EQ a0, 5, 0x75

  // Misaligned store
  la s7, 1f
  addi s6, s2, 3
  TRAP_EXPECT 8, 6, 0x80
  T_START
  sh a1, 3(s2)
  TEST_FAIL 0x83
  TARGET_AT 0
1:
  T_CHECK 8, 0x84

  // Load and store outside the address map
  la s7, 1f
  li s6, 0
  TRAP_EXPECT 8, 5, 0x90
  T_START
  lw a1, 0(zero)
  TEST_FAIL 0x93
  TARGET_AT 0
1:
  T_CHECK 8, 0x94

  li t0, 0x90000000
  la s7, 1f
  li s6, 0x90000004
  TRAP_EXPECT 8, 7, 0xa0
  T_START
  sw a1, 4(t0)
  TEST_FAIL 0xa3
  TARGET_AT 0
1:
  T_CHECK 8, 0xa4

  // Fetch outside ITCM: the jalr costs 4, the faulting instruction issues
  // and traps in WB
  li t0, 0x00001000
  la s7, 1f
  li s6, 0x00001000
  TRAP_EXPECT 13, 1, 0xb0
  T_START
  jalr zero, 0(t0)
  TEST_FAIL 0xb3
  TARGET_AT 0
1:
  T_CHECK 8, 0xb4

  // An ITCM store behind an ecall: its second frozen cycle falls after the
  // trap and is dropped, and it writes nothing
  lw a2, 0(s3)
  li a0, 0x600dbeef
  la s7, 1f
  li s6, 0
  TRAP_EXPECT 8, 11, 0xc0
  T_START
  ecall
  sw a0, 0(s3)
  TEST_FAIL 0xc3
  TARGET_AT 0
1:
  T_CHECK 8, 0xc4
  lw a3, 0(s3)
  CHECK_REG a2, a3, 0xc5

  // An ITCM load ahead of an ecall: its frozen cycle lies before the trap
  la s7, 1f
  li s6, 0
  TRAP_EXPECT 9, 11, 0xd0
  T_START
  lw a1, 0(s3)
  ecall
  TEST_FAIL 0xd3
  TARGET_AT 0
1:
  T_CHECK 8, 0xd4

  TEST_PASS

// Handler: first instruction stamps the cycle
  .balign 8
  .word 0
trap_handler:
  csrr s1, mcycle
  sub s1, s1, s0
  bne s1, s4, trap_fail
  addi s8, s8, 1
  csrr t0, mcause
  bne t0, s5, trap_fail
  addi s8, s8, 1
  csrr t0, mtval
  bne t0, s6, trap_fail
  csrw mepc, s7
  T_START
  mret

trap_fail:
  la t5, tohost
  sw s8, 0(t5)
1:
  j 1b

  T_BUFFERS
