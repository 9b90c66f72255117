// Helpers for the model's stacking programs
#ifndef STACK_H
#define STACK_H

#include "../../tests/cases/irq/irq.h"

#define MSTACK 0x7C9
#define MSTACK_EN 1
#define MSTACK_FRAME 2
#define MSTACK_PFRAME 4
#define FCSR 0x003
#define FRAME_BYTES 80

// Status word fields
#define ST_MPIE (1 << 7)
#define ST_MPP_M (3 << 11)
#define ST_LEVEL(n) ((n) << 16)
#define ST_SAVED(n) ((n) << 20)
#define ST_FRAME (1 << 24)
#define ST_PFRAME (1 << 25)
#define ST_PMPIE (1 << 27)
#define ST_PMPP_M (3 << 28)

// Fail with code unless reg equals value; s11 is clobbered
.macro CHECK_IS reg, value, code
  li s11, \value
  beq \reg, s11, 97f
  TEST_FAIL \code
97:
.endm

// A known value in every register the frame keeps
.macro FRAME_PATTERN
  li x1, 0x01000001
  li x5, 0x05000005
  li x6, 0x06000006
  li x7, 0x07000007
  li x10, 0x0A00000A
  li x11, 0x0B00000B
  li x12, 0x0C00000C
  li x13, 0x0D00000D
  li x14, 0x0E00000E
  li x15, 0x0F00000F
  li x16, 0x10000010
  li x17, 0x11000011
  li x28, 0x1C00001C
  li x29, 0x1D00001D
  li x30, 0x1E00001E
  li x31, 0x1F00001F
.endm

// Every frame register still holds its pattern; codes base to base + 15
.macro FRAME_PATTERN_CHECK base
  CHECK_IS x1, 0x01000001, \base
  CHECK_IS x5, 0x05000005, \base + 1
  CHECK_IS x6, 0x06000006, \base + 2
  CHECK_IS x7, 0x07000007, \base + 3
  CHECK_IS x10, 0x0A00000A, \base + 4
  CHECK_IS x11, 0x0B00000B, \base + 5
  CHECK_IS x12, 0x0C00000C, \base + 6
  CHECK_IS x13, 0x0D00000D, \base + 7
  CHECK_IS x14, 0x0E00000E, \base + 8
  CHECK_IS x15, 0x0F00000F, \base + 9
  CHECK_IS x16, 0x10000010, \base + 10
  CHECK_IS x17, 0x11000011, \base + 11
  CHECK_IS x28, 0x1C00001C, \base + 12
  CHECK_IS x29, 0x1D00001D, \base + 13
  CHECK_IS x30, 0x1E00001E, \base + 14
  CHECK_IS x31, 0x1F00001F, \base + 15
.endm

// Clobber every frame register, as a C handler may
.macro FRAME_CLOBBER
  .irp reg, x1, x5, x6, x7, x10, x11, x12, x13, x14, x15, x16, x17, x28, x29, x30, x31
  li \reg, -1
  .endr
.endm

// Copy the 20 words of the frame at sp to the words at \log
.macro FRAME_COPY log
  la t0, \log
  mv t1, sp
  addi t2, sp, FRAME_BYTES
96:
  lw t3, 0(t1)
  sw t3, 0(t0)
  addi t0, t0, 4
  addi t1, t1, 4
  bne t1, t2, 96b
.endm

// Check the register words of a copied frame against the pattern
.macro FRAME_LOG_CHECK log, base
  la s10, \log
  lw s9, 8(s10)
  CHECK_IS s9, 0x01000001, \base
  lw s9, 12(s10)
  CHECK_IS s9, 0x05000005, \base + 1
  lw s9, 20(s10)
  CHECK_IS s9, 0x07000007, \base + 2
  lw s9, 24(s10)
  CHECK_IS s9, 0x0A00000A, \base + 3
  lw s9, 52(s10)
  CHECK_IS s9, 0x11000011, \base + 4
  lw s9, 56(s10)
  CHECK_IS s9, 0x1C00001C, \base + 5
  lw s9, 68(s10)
  CHECK_IS s9, 0x1F00001F, \base + 6
  lw s9, 76(s10)
  CHECK_IS s9, 0, \base + 7
.endm

#endif
