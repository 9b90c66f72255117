// Every transfer kind to a target at each halfword offset of a fetch packet.
// At offset 6 the 32-bit csrr at the target spans two packets.
#include "timing.h"

// jal, BTIC miss: 2 cycles lost
.macro JAL_TO offset, code
  T_START
  jal zero, 1f
  TARGET_AT \offset
1:
  T_CHECK 4, \code
.endm

// Forward branch taken: mispredict
.macro MISPREDICT_TO offset, code
  T_START
  beq zero, zero, 1f
  TARGET_AT \offset
1:
  T_CHECK 6, \code
.endm

.macro JALR_TO offset, code
  la t0, 1f
  T_START
  jalr zero, 0(t0)
  TARGET_AT \offset
1:
  T_CHECK 6, \code
.endm

// Backward branch taken as predicted
.macro BACKWARD_TO offset, code
  T_START
  j 2f
  TARGET_AT \offset
1:
  T_CHECK 7, \code
  j 3f
2:
  beq zero, zero, 1b
3:
.endm

// Backward branch not taken: the fall-through lies at the offset
.macro FALLTHROUGH_TO offset, code
  j 4f
1:
  TEST_FAIL \code + 0x80
4:
  T_START
  j 2f
  .balign 8
  .rept ((\offset + 4) % 8) / 2
  c.nop
  .endr
2:
  bne zero, zero, 1b
  T_CHECK 9, \code
.endm

// A 16-bit first instruction, then a 32-bit one across the packet edge
.macro JAL_SPLIT_SECOND code
  T_START
  jal zero, 1f
  TARGET_AT 4
1:
  c.addi a0, 1
  csrr s1, mcycle
  sub s1, s1, s0
  CHECK_EQ s1, 5, \code
.endm

  TEST_BEGIN
  T_SETUP

  JAL_TO 0, 0x10
  JAL_TO 2, 0x11
  JAL_TO 4, 0x12
  JAL_TO 6, 0x13

  MISPREDICT_TO 0, 0x20
  MISPREDICT_TO 2, 0x21
  MISPREDICT_TO 4, 0x22
  MISPREDICT_TO 6, 0x23

  JALR_TO 0, 0x30
  JALR_TO 2, 0x31
  JALR_TO 4, 0x32
  JALR_TO 6, 0x33

  BACKWARD_TO 0, 0x40
  BACKWARD_TO 2, 0x41
  BACKWARD_TO 4, 0x42
  BACKWARD_TO 6, 0x43

  FALLTHROUGH_TO 0, 0x50
  FALLTHROUGH_TO 2, 0x51
  FALLTHROUGH_TO 4, 0x52
  FALLTHROUGH_TO 6, 0x53

  JAL_SPLIT_SECOND 0x60

  TEST_PASS

  T_BUFFERS
