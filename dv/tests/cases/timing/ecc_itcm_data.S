// Corrected and uncorrectable errors in ITCM words that the data port reads.
// The words sit in read-only data well past the last instruction, where
// fetch never reads.
// tb-args: +flip=@itcm_store:70,@itcm_once:17,@itcm_other:2 +double=@itcm_bad
#include "ecc.h"

  TEST_BEGIN
  la t0, ecc_skip
  csrw mtvec, t0
  la s0, itcm_once
  la s1, itcm_other
  la s2, itcm_store
  la s3, itcm_bad
  ECC_READ

  // A store reads a check bit error, reports it and writes the corrected
  // merge, so a load after it finds the word clean
  sh s0, 2(s2)
  ECC_QUIET
  ECC_READ
  lw t1, 4(s2)
  ECC_READ

  // A load corrects a data bit error and queues its scrub
  csrw MITCMERR, zero
  ECC_QUIET
  lw t1, 4(s0)
  ECC_READ

  // Uncorrectable: the load and the store fault and are captured
  csrw MITCMERR, zero
  ECC_QUIET
  lw t1, 0(s3)
  ECC_QUIET
  ECC_READ
  sb t1, 5(s3)
  ECC_QUIET
  ECC_READ

  // Another corrected word is captured and counted, whether or not the
  // scrubber has room for it yet
  csrw MITCMERR, zero
  ECC_QUIET
  lw t1, 0(s1)
  ECC_READ

  // The scrub of the first word waits for a cycle that fetch leaves free,
  // so the model does not know whether this second read still reports
  lw t1, 0(s0)
  ECC_READ
  TEST_PASS

  ECC_SKIP_HANDLER

  .section .rodata
  .balign 8
  .skip 256
itcm_store:
  .word 0x01234567, 0x89abcdef
itcm_once:
  .word 0x02468ace, 0x13579bdf
itcm_other:
  .word 0x0f0f0f0f, 0xf0f0f0f0
itcm_bad:
  .word 0x11223344, 0x55667788
