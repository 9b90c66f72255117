// A stacked mret that chains in the cycle in which it would request the
// doubleword with a corrected error. For k = 0 to 9 a hand-built frame
// has one flipped data bit in DW k, and source 1 arrives so that the mret
// chains in m+k. The reads stop before DW k, so the chained handler sees no
// new report. Its own mret then reads the whole frame, which reports the
// error exactly once and returns to the thread with every register restored.
// Sync pulse k comes in A = 400 + 300 k and source 1 rises in A + 7 + k. The
// mret is in WB from A + 11, so it chains in A + 11 + k.
// tb-args: +irq=400:0:1,401:0:0,407:1:1,408:1:0,700:0:1,701:0:0,708:1:1,709:1:0,1000:0:1,1001:0:0,1009:1:1,1010:1:0,1300:0:1,1301:0:0,1310:1:1,1311:1:0,1600:0:1,1601:0:0,1611:1:1,1612:1:0,1900:0:1,1901:0:0,1912:1:1,1913:1:0,2200:0:1,2201:0:0,2213:1:1,2214:1:0,2500:0:1,2501:0:0,2514:1:1,2515:1:0,2800:0:1,2801:0:0,2815:1:1,2816:1:0,3100:0:1,3101:0:0,3116:1:1,3117:1:0 +flip=@frame_0_dw0:3,@frame_1_dw1:9,@frame_2_dw2:17,@frame_3_dw3:24,@frame_4_dw4:33,@frame_5_dw5:40,@frame_6_dw6:47,@frame_7_dw7:52,@frame_8_dw8:61,@frame_9_dw9:36
#include "stack.h"

#define SEED_F 0x0B000000
#define FRAME_STATUS STATUS_WORD(0, PRIV_M, 0, 0, 0, 0, 0, PRIV_M)
#define DTCM_BASE 0x80100000
#define CAPTURE_VALID 0x80000000

#define MDTCMERR 0x7D2
#define MDTCMSYN 0x7D3

// One step: the sync pulse ends the wfi and the mret issues right behind it
.macro STEP k
  csrw MDTCMERR, zero
  csrr s5, mhpmcounter5
  mv s6, s9
  li s3, -1
  li s4, -1
  csrwi MSTACK, MSTACK_EN | MSTACK_FRAME
  la sp, frame_\k
  li t0, AMS_MSTATUS_MPIE
  csrs mstatus, t0
  .balign 8
  wfi
  mret

  // Never reached. Nothing here may load or store, because it lies on the
  // mret's wrong path.
95:
  j 95b
resume_\k:

  // Handler ran once and saw neither a report nor a count
  addi s6, s6, 1
  CHECK_REG s9, s6, 0x20 + \k
  CHECK_REG s3, s5, 0x30 + \k
  SCHECK s4, 0, 0x40 + \k

  // Its mret reported DW k once
  csrr s7, mhpmcounter5
  sub s7, s7, s5
  SCHECK s7, 1, 0x50 + \k
  csrr s7, MDTCMERR
  la s8, frame_\k + 8 * \k
  li s10, DTCM_BASE
  sub s8, s8, s10
  srli s8, s8, 3
  li s10, CAPTURE_VALID
  or s8, s8, s10
  CHECK_REG s7, s8, 0x60 + \k
  csrr s8, MDTCMSYN

  // Thread state as the frame gave it
  CHECK_FRAME_REGS SEED_F, 0x70 + \k
  la s7, frame_\k + FRAME_BYTES
  CHECK_REG sp, s7, 0x80 + \k
  csrr s7, MSTACK
  SCHECK s7, MSTACK_EN, 0x90 + \k
.endm

.macro FRAME_WORDS k
frame_\k\()_dw0:
  .word resume_\k, FRAME_STATUS
frame_\k\()_dw1:
  .word PATTERN(SEED_F, 1), PATTERN(SEED_F, 5)
frame_\k\()_dw2:
  .word PATTERN(SEED_F, 6), PATTERN(SEED_F, 7)
frame_\k\()_dw3:
  .word PATTERN(SEED_F, 10), PATTERN(SEED_F, 11)
frame_\k\()_dw4:
  .word PATTERN(SEED_F, 12), PATTERN(SEED_F, 13)
frame_\k\()_dw5:
  .word PATTERN(SEED_F, 14), PATTERN(SEED_F, 15)
frame_\k\()_dw6:
  .word PATTERN(SEED_F, 16), PATTERN(SEED_F, 17)
frame_\k\()_dw7:
  .word PATTERN(SEED_F, 28), PATTERN(SEED_F, 29)
frame_\k\()_dw8:
  .word PATTERN(SEED_F, 30), PATTERN(SEED_F, 31)
frame_\k\()_dw9:
  .word 0, 0
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  SYNC_ENABLE
  csrw CSR_FCSR, zero
  MSTATUS_KNOWN
  li s9, 0

  STEP 0
  STEP 1
  STEP 2
  STEP 3
  STEP 4
  STEP 5
  STEP 6
  STEP 7
  STEP 8
  STEP 9
  TEST_PASS

  // Chained handler: frame registers and x2 left alone
  .balign 8
handler_1:
  csrr s3, mhpmcounter5
  csrr s4, MDTCMERR
  addi s9, s9, 1
  mret
1:
  j 1b

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  IRQ_LOG 1

  .section .data

  .balign 16
frame_0:
  FRAME_WORDS 0
  .balign 16
frame_1:
  FRAME_WORDS 1
  .balign 16
frame_2:
  FRAME_WORDS 2
  .balign 16
frame_3:
  FRAME_WORDS 3
  .balign 16
frame_4:
  FRAME_WORDS 4
  .balign 16
frame_5:
  FRAME_WORDS 5
  .balign 16
frame_6:
  FRAME_WORDS 6
  .balign 16
frame_7:
  FRAME_WORDS 7
  .balign 16
frame_8:
  FRAME_WORDS 8
  .balign 16
frame_9:
  FRAME_WORDS 9
