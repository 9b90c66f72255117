// An interrupt taken in every cycle around four pipelined float ops, each
// raising its own flags: an op in WB at the take commits and keeps its
// flags, a younger one is flushed, leaves no flag and runs again after the
// mret. The handler reads fflags, so each take shows which ones committed.
// tb-args: +irq=400:0:1,401:0:0,402:1:1,403:1:0,480:0:1,481:0:0,483:1:1,484:1:0,560:0:1,561:0:0,564:1:1,565:1:0,640:0:1,641:0:0,645:1:1,646:1:0,720:0:1,721:0:0,726:1:1,727:1:0,800:0:1,801:0:0,807:1:1,808:1:0,880:0:1,881:0:0,888:1:1,889:1:0,960:0:1,961:0:0,969:1:1,970:1:0,1040:0:1,1041:0:0,1050:1:1,1051:1:0,1120:0:1,1121:0:0,1131:1:1,1132:1:0
#include "../irq/irq.h"
#include "fpu.h"

// Sync pulse r comes in A = 400 + 80 r and source 1 changes in A + 2 + r,
// so the take falls in A + 6 to A + 15. The ops issue in A + 8 to A + 11
// and commit in A + 11 to A + 14.
#define ROUNDS 10

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  SYNC_ENABLE
  csrsi mstatus, AMS_MSTATUS_MIE
  li s4, 0
  li a1, 0x3F800000
  li a2, 0x3EAAAAAB
  li a4, 0x7F000000
  li a5, 0x40000000
  li a7, 0x7FA00000
  li t1, 0x00800001
  li t2, 0x3F000000

  li s3, ROUNDS
1:
  csrwi fflags, 0
  wfi
  fadd.s a0, a1, a2
  fmul.s a3, a4, a5
  fsub.s a6, a7, a1
  addi s3, s3, -1
  fmul.s t0, t1, t2
  csrr s5, fflags
  CHECK_EQ s5, FFLAGS_NV | FFLAGS_OF | FFLAGS_UF | FFLAGS_NX, 2
  CHECK_EQ a0, 0x3FAAAAAB, 3
  CHECK_EQ a3, 0x7F800000, 4
  CHECK_EQ a6, QNAN, 5
  CHECK_EQ t0, 0x00400000, 6
  bnez s3, 1b
  CHECK_EQ s4, ROUNDS, 7
  TEST_PASS

// The handler uses s7 to s9 only, so that a take inside a check leaves it
// intact
  .balign 8
handler_1:
  csrr s7, mcycle
  csrr s8, mepc
  csrr s9, fflags
  addi s4, s4, 1
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  IRQ_LOG 4
