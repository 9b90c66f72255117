# An interrupt taken while a fill collects. After a wfi woken by source 0 in
# cycle A, two ITCM loads issue in A+8 and A+9 and freeze A+10 and A+11, and
# a jal that misses pairs with the second load, so it commits in A+12 and
# its target can issue in A+14 at the earliest. Source 1 is then taken in
# A+11 to A+16 (its line changes four cycles earlier). Taken in A+11 it
# flushes the jal, which runs again after the handler and fills. Taken in
# A+12 to A+14 it comes before the target issues, so the miss leaves the
# table alone and the next call misses again. Taken later, the fill counts.
# Every call after that hits.
# tb-args: +irq=400:0:1,401:0:0,407:1:1,408:1:0,550:0:1,551:0:0,558:1:1,559:1:0,700:0:1,701:0:0,709:1:1,710:1:0,850:0:1,851:0:0,860:1:1,861:1:0,1000:0:1,1001:0:0,1011:1:1,1012:1:0,1150:0:1,1151:0:0,1162:1:1,1163:1:0
#include "btic.h"
#include "../irq/irq.h"

.macro EXPERIMENT k, misses, code
  wfi
  lw t1, 0(s8)
  lw t2, 4(s8)
  jal ra, target_\k
  MISS_BEGIN
  jal ra, target_\k
  MISS_END \misses, \code
  MISS_BEGIN
  TIME_BEGIN
  jal ra, target_\k
  TIME_END 8, \code + 1
  MISS_END 0, \code + 2
  RECORD s9, \k + 1, \code + 3
.endm

.macro TARGET k
  .balign 8
target_\k:
  addi a0, a0, 1
  addi a1, a1, 1
  ret
.endm

TEST_BEGIN
  li s10, 0
  li s9, 0
  la s8, itcm_words
  IRQ_INIT vectors
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 3
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE
  fence.i

  EXPERIMENT 0, 0, 20
  EXPERIMENT 1, 1, 24
  EXPERIMENT 2, 1, 28
  EXPERIMENT 3, 1, 32
  EXPERIMENT 4, 0, 36
  EXPERIMENT 5, 0, 40
  CHECKS_DONE

  TARGET 0
  TARGET 1
  TARGET 2
  TARGET 3
  TARGET 4
  TARGET 5

  .balign 8
handler_1:
  addi s9, s9, 1
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  .balign 8
itcm_words:
  .word 0x11, 0x22

  IRQ_LOG 1
