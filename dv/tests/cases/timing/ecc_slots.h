// Slave slots counted in mhpmcounter6: full beats into ITCM take one slot
// each and a partial beat two, and unused slots of slot mode do not count.
// The counter is read all along, written and inhibited.
#include "ecc.h"

// Reads of the counters spread over about 25 cycles each
.macro SLOT_READS count
  li s1, \count
1:
  csrr a5, mhpmcounter6
  csrr a6, mhpmcounter6h
  div t2, s2, s3
  addi s1, s1, -1
  bnez s1, 1b
.endm

.macro ECC_SLOTS_BODY slot_mode
  TEST_BEGIN
  li t0, \slot_mode
  csrw MTCMARB, t0
  li s2, 1000
  li s3, 7
  SLOT_READS 30

  li t0, 0x1000
  csrw mhpmcounter6, t0
  SLOT_READS 20

  li t0, 0x40
  csrw mcountinhibit, t0
  SLOT_READS 15
  csrw mcountinhibit, zero
  SLOT_READS 25
  ECC_READ
  TEST_PASS

  .section .rodata
  .balign 8
  .skip 256
slot_target:
  .word 0, 0, 0, 0, 0, 0
slot_source:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x55555555, 0x66666666
.endm
