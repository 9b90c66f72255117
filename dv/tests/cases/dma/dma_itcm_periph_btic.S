// BTIC misses of jals paired behind peripheral loads that slave writes into ITCM flush
// tb-args: +periph_mem=40000000:40000fff +periph_latency=40 +slot_phase=random +dma_itcm_write=463:@itcm_target:@itcm_source:1,611:@itcm_target:@itcm_source:1,759:@itcm_target:@itcm_source:1,1067:@itcm_target:@itcm_source:1,1243:@itcm_target:@itcm_source:1,1419:@itcm_target:@itcm_source:1,1765:@itcm_target:@itcm_source:1,1917:@itcm_target:@itcm_source:1,2069:@itcm_target:@itcm_source:1,2386:@itcm_target:@itcm_source:1,2568:@itcm_target:@itcm_source:1,2750:@itcm_target:@itcm_source:1
// tb-seeds: 1 2 3 4
#include "../btic/btic.h"

.option norvc

#define CSR_MTCMARB 0x7C8
#define PERIPH_MEM 0x40000000
#define LOAD_VALUE 5

// Every pass flushes the BTIC first, so the paired jal always misses. A
// write in the load's wait drops that fill, and the plain call then misses.
.macro CALLS passes
  li s7, \passes
1:
  fence.i
  lw t1, 0(s1)
  jal ra, add_load
  MISS_BEGIN
  jal ra, add_load
  csrr s3, mhpmcounter3
  sub s3, s3, s2
  add s8, s8, s3
  addi s7, s7, -1
  bnez s7, 1b
.endm

// Only entries 0 and 1 are unlocked. A pass fills both, the paired jal's
// and then the jump's, unless a write dropped the jal's fill and left the
// round-robin pointer for the jump. Count the passes with one valid entry.
.macro VICTIMS passes
  li s7, \passes
1:
  fence.i
  lw t1, 0(s1)
  jal ra, add_load
  j 2f
  nop
2:
  csrwi CSR_MBTICSEL, 0
  csrr t2, CSR_MBTICTAG
  csrwi CSR_MBTICSEL, 1
  csrr t3, CSR_MBTICTAG
  srli t2, t2, 1
  andi t2, t2, 1
  srli t3, t3, 1
  andi t3, t3, 1
  add t2, t2, t3
  addi t2, t2, -1
  seqz t2, t2
  add s9, s9, t2
  addi s7, s7, -1
  bnez s7, 1b
.endm

  TEST_BEGIN
  li s10, 0
  li s1, PERIPH_MEM
  li t0, LOAD_VALUE
  sw t0, 0(s1)
  li s6, 0
  li s8, 0
  li s9, 0

  // lock entries 2 to 15 on tags that no transfer reaches
  la s4, lock_tags
  li s5, 2
  li s11, 16
3:
  csrw CSR_MBTICSEL, s5
  slli t0, s5, 3
  add t0, t0, s4
  ori t0, t0, 1
  csrw CSR_MBTICTAG, t0
  addi s5, s5, 1
  blt s5, s11, 3b

  // strict mode
  CALLS 8
  VICTIMS 8

  // slot mode
  li t0, 1
  csrw CSR_MTCMARB, t0
  CALLS 8
  VICTIMS 8
  csrw CSR_MTCMARB, zero

  // The writes are pending 8 cycles into the loads' waits in passes 2, 4
  // and 6 of every loop, so their slots fall in the waits at any phase
  RECORD s8, 6, 10
  RECORD s9, 6, 11
  RECORD s6, 48 * LOAD_VALUE, 12
  CHECKS_DONE

add_load:
  add s6, s6, t1
  ret

  .balign 8
lock_tags:
  .skip 128
itcm_target:
  .word 0, 0
itcm_source:
  .word 0x5a5a0003, 0xa5a50004
