// BTIC hits of transfers paired behind peripheral accesses whose wait a slave write into ITCM flushes
// tb-args: +periph_mem=40000000:40000fff +periph_latency=40 +max_errors=40 +slot_phase=random +dma_itcm_write=505:@itcm_target:@itcm_source:1,717:@itcm_target:@itcm_source:1,929:@itcm_target:@itcm_source:1,1453:@itcm_target:@itcm_source:1,1797:@itcm_target:@itcm_source:1,2141:@itcm_target:@itcm_source:1,2734:@itcm_target:@itcm_source:1,2954:@itcm_target:@itcm_source:1,3175:@itcm_target:@itcm_source:1,3716:@itcm_target:@itcm_source:1,4066:@itcm_target:@itcm_source:1,4415:@itcm_target:@itcm_source:1
// tb-seeds: 1 2 3 4
#include "../btic/btic.h"

.option norvc

#define CSR_MTCMARB 0x7C8
#define PERIPH_MEM 0x40000000
#define LOAD_VALUE 5

// Valid entries among 0 and 1, added to \sum
.macro COUNT_VALID sum
  csrwi CSR_MBTICSEL, 0
  csrr t2, CSR_MBTICTAG
  csrwi CSR_MBTICSEL, 1
  csrr t3, CSR_MBTICTAG
  srli t2, t2, 1
  andi t2, t2, 1
  srli t3, t3, 1
  andi t3, t3, 1
  add \sum, \sum, t2
  add \sum, \sum, t3
.endm

// The first call fills add_load's entry, so the jal paired behind the load
// hits. The target's first instruction does not wait for the load and issues
// in the next cycle, before any slot in the wait. mhpmcounter3 is cleared
// before each count, so that a wrong count shows in its own pass only. The
// commit check compares the count over the pair, valid entries after it go
// to s9 and misses of the next call to s4.
.macro JAL_HITS passes
  li s7, \passes
1:
  fence.i
  jal ra, add_load
  csrw mhpmcounter3, zero
  lw t1, 0(s1)
  jal ra, add_load
  csrr s3, mhpmcounter3
  COUNT_VALID s9
  csrw mhpmcounter3, zero
  jal ra, add_load
  csrr s3, mhpmcounter3
  add s4, s4, s3
  addi s7, s7, -1
  bnez s7, 1b
.endm

// Three turns of a loop whose backward branch is paired behind a peripheral
// store. The first turn misses and fills, the second hits and the third
// falls through. The sw waits for the addi, so that it leads its group. The
// commit check compares the count over the loop, and valid entries after it
// go to s9.
.macro BRANCH_HITS passes
  li s7, \passes
1:
  fence.i
  li t4, 3
  csrw mhpmcounter3, zero
2:
  addi t4, t4, -1
  sw t4, 4(s1)
  bnez t4, 2b
  csrr s3, mhpmcounter3
  COUNT_VALID s9
  addi s7, s7, -1
  bnez s7, 1b
.endm

  TEST_BEGIN
  li s10, 0
  li s1, PERIPH_MEM
  li t0, LOAD_VALUE
  sw t0, 0(s1)
  mv t1, t0
  li s4, 0
  li s5, 0
  li s6, 0
  li s9, 0

  // lock entries 2 to 15 on tags that no transfer reaches
  la s0, lock_tags
  li s2, 2
  li s3, 16
3:
  csrw CSR_MBTICSEL, s2
  slli t0, s2, 3
  add t0, t0, s0
  ori t0, t0, 1
  csrw CSR_MBTICTAG, t0
  addi s2, s2, 1
  blt s2, s3, 3b

  // strict mode
  JAL_HITS 8
  BRANCH_HITS 8

  // slot mode
  li t0, 1
  csrw CSR_MTCMARB, t0
  JAL_HITS 8
  BRANCH_HITS 8
  csrw CSR_MTCMARB, zero

  // Each write is offered 6 cycles after the access of pass 2, 4 or 6 goes
  // out, in the second turn for the loops, so its slot falls in the wait at
  // any phase. It flushes the BTIC after the hit and before the pair
  // commits, so no entry is valid after the pair and the next call misses.
  RECORD s9, 32 - 12, 10
  RECORD s4, 6, 11
  RECORD s5, 48, 12
  RECORD s6, 48 * LOAD_VALUE, 13
  CHECKS_DONE

add_load:
  addi s5, s5, 1
  add s6, s6, t1
  ret

  .balign 8
lock_tags:
  .skip 128
itcm_target:
  .word 0, 0
itcm_source:
  .word 0x5a5a0005, 0xa5a50006
