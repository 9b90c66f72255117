// Helpers for the BTIC programs: cycle and miss counts around the code under test
#ifndef BTIC_H
#define BTIC_H

#include "ams_test.h"

.option norelax

#define CSR_MBTICSEL 0x7C0
#define CSR_MBTICTAG 0x7C1

// Checks do not branch, so that an ISA simulator, whose counters differ,
// follows the same path up to CHECKS_DONE. The first failing check leaves
// its code in s10.
.macro RECORD reg, expected, code
  li t6, \expected
  sub t6, \reg, t6
  snez t6, t6
  seqz t5, s10
  and t6, t6, t5
  neg t6, t6
  andi t6, t6, \code
  or s10, s10, t6
.endm

// Report the first failing check, or a pass
.macro CHECKS_DONE
  li t6, AMS_PASS
  beqz s10, 97f
  mv t6, s10
97:
  la t5, tohost
  sw t6, 0(t5)
96:
  j 96b
.endm

// The opening csrr issues alone in c0 and the closing one in c1, so the
// difference is the issue distance. Code between them starts at c0 + 1.
.macro TIME_BEGIN
  csrr s0, mcycle
.endm

.macro TIME_END expected, code
  csrr s1, mcycle
  sub s1, s1, s0
  RECORD s1, \expected, \code
.endm

// BTIC misses (mhpmcounter3) between the two reads
.macro MISS_BEGIN
  csrr s2, mhpmcounter3
.endm

.macro MISS_END expected, code
  csrr s3, mhpmcounter3
  sub s3, s3, s2
  RECORD s3, \expected, \code
.endm

// Put the label that follows \before bytes of code at byte \offset of an
// 8-byte fetch packet. The padding runs once, ahead of the timed code.
.macro PLACE offset, before
  .option push
  .option rvc
  .balign 8
  .rept ((\offset - \before) & 7) / 2
  c.nop
  .endr
  .option pop
.endm

// Lock entry \entry of the BTIC for the target in \reg; t6 is clobbered
.macro BTIC_LOCK entry, reg
  li t6, \entry
  csrw CSR_MBTICSEL, t6
  ori t6, \reg, 1
  csrw CSR_MBTICTAG, t6
.endm

#endif
