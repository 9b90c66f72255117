// Helpers for the programs with TCM errors. The captures and counters are
// read into registers, and the commit check compares each read with the model.
#ifndef ECC_H
#define ECC_H

#include "ams_test.h"

#define MITCMERR 0x7D0
#define MITCMSYN 0x7D1
#define MDTCMERR 0x7D2
#define MDTCMSYN 0x7D3
#define MTCMARB 0x7C8

.macro ECC_READ
  csrr a0, MITCMERR
  csrr a1, MITCMSYN
  csrr a2, MDTCMERR
  csrr a3, MDTCMSYN
  csrr a4, mhpmcounter5
  csrr a5, mhpmcounter6
.endm

// No loads or stores for as long as younger instructions can be in flight,
// so that nothing flushed by a trap or a refetch reads a word with an error
.macro ECC_QUIET
  .rept 6
  nop
  .endr
.endm

// Trap handler that steps over the 4-byte instruction that faulted
.macro ECC_SKIP_HANDLER
  .balign 4
ecc_skip:
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret
  ECC_QUIET
.endm

#endif
