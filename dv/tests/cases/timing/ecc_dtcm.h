// Corrected and uncorrectable DTCM errors read by loads and stores: the
// capture, the corrected count and the scrub that keeps a second read quiet.
// The words and the bits flipped in them are on each program's tb-args line.
#include "ecc.h"

.macro ECC_DTCM_BODY slot_mode
  TEST_BEGIN
  li t0, \slot_mode
  csrw MTCMARB, t0
  la t0, ecc_skip
  csrw mtvec, t0
  la s0, dtcm_once
  la s1, dtcm_twice
  la s2, dtcm_store
  la s3, dtcm_bad
  la s4, dtcm_late
  ECC_READ

  // A data bit: corrected, captured and counted once. The scrub lands
  // before the second load, which reports nothing.
  lw t1, 0(s0)
  ECC_READ
  lw t1, 4(s0)
  ECC_READ

  // Clear, then two loads back to back on a check bit error: the second
  // reads before the scrub, counts again and overflows the capture
  csrw MDTCMERR, zero
  ECC_QUIET
  ECC_READ
  lw t1, 0(s1)
  lw t2, 4(s1)
  ECC_READ
  lw t1, 0(s1)
  ECC_READ

  // A store merges into the corrected word and writes it back
  csrw MDTCMERR, zero
  ECC_QUIET
  sb t1, 3(s2)
  lw t2, 0(s2)
  ECC_READ

  // Uncorrectable: the load and the store fault, are captured and not counted
  csrw MDTCMERR, zero
  ECC_QUIET
  lw t1, 0(s3)
  ECC_QUIET
  ECC_READ
  sw t1, 4(s3)
  ECC_QUIET
  ECC_READ

  // The count goes on from a written value. The inhibit takes effect in the
  // cycle after its write, which is the report cycle of the load right
  // behind it, so only the later error is missed.
  li t0, 0x100
  csrw mhpmcounter5, t0
  csrw MDTCMERR, zero
  ECC_QUIET
  la s5, dtcm_missed
  li t0, 0x20
  csrw mcountinhibit, t0
  lw t1, 0(s4)
  ECC_QUIET
  lw t2, 0(s5)
  csrw mcountinhibit, zero
  ECC_READ
  lw t1, 4(s4)
  lw t2, 4(s5)
  ECC_READ
  TEST_PASS

  ECC_SKIP_HANDLER

  .data
  .balign 8
dtcm_once:
  .word 0x11111111, 0x22222222
dtcm_twice:
  .word 0x33333333, 0x44444444
dtcm_store:
  .word 0x55555555, 0x66666666
dtcm_bad:
  .word 0x77777777, 0x88888888
dtcm_late:
  .word 0x99999999, 0xaaaaaaaa
dtcm_missed:
  .word 0xbbbbbbbb, 0xcccccccc
.endm
