# Locked BTIC entries set through mbticsel and mbtictag. A locked entry is
# never replaced, refills on the first miss after a flush or a tag write, and
# when every entry is locked a target without an entry misses every time.
# Each call of loop_fn looks up its own entry point once and the loop head
# lock_target twice.
#include "btic.h"

# \count jumps in a row, each to the next instruction
.macro JUMP_CHAIN count
  .rept \count
  j 2f
2:
  .endr
.endm

# Write \value to mbtictag for every entry; t0 to t2 are clobbered
.macro TAG_ALL value
  li t0, 0
  li t1, 16
  li t2, \value
3:
  csrw CSR_MBTICSEL, t0
  csrw CSR_MBTICTAG, t2
  addi t0, t0, 1
  bne t0, t1, 3b
.endm

.macro CALL_MISSES expected, code
  MISS_BEGIN
  jal ra, loop_fn
  MISS_END \expected, \code
.endm

TEST_BEGIN
  li s10, 0
  # mbticsel keeps bits 3:0
  li t0, 0x25
  csrw CSR_MBTICSEL, t0
  csrr t1, CSR_MBTICSEL
  RECORD t1, 5, 10
  csrwi CSR_MBTICSEL, 31
  csrr t1, CSR_MBTICSEL
  RECORD t1, 15, 11

  # lock entry 5 for the loop head: the call and the head miss once
  fence.i
  la s4, lock_target
  BTIC_LOCK 5, s4
  CALL_MISSES 2, 12

  # 20 other targets replace every unlocked entry but not the locked one
  MISS_BEGIN
  JUMP_CHAIN 20
  MISS_END 20, 13

  # the call misses at c0+1, li c0+4, then addi and bnez one after the other
  # with both branches hitting (c0+6, c0+8), the last bnez at c0+10 falls
  # through, ret c0+15 and the read at c0+20
  MISS_BEGIN
  TIME_BEGIN
  jal ra, loop_fn
  TIME_END 20, 14
  MISS_END 1, 15

  # a flush clears the locked entry too, and it refills on the next miss
  fence.i
  CALL_MISSES 2, 16
  CALL_MISSES 0, 17

  # so does a store of any size into ITCM
  la s5, btic_itcm_word
  sw zero, 0(s5)
  CALL_MISSES 2, 18
  sh zero, 2(s5)
  CALL_MISSES 2, 19
  sb zero, 3(s5)
  CALL_MISSES 2, 20

  # but not a store into DTCM
  la s6, btic_dtcm_word
  sw zero, 0(s6)
  CALL_MISSES 0, 21

  # writing the tag again clears the entry's valid bit
  BTIC_LOCK 5, s4
  CALL_MISSES 1, 22
  CALL_MISSES 0, 23

  # unlocked, the entry is replaced like any other
  li t0, 5
  csrw CSR_MBTICSEL, t0
  csrw CSR_MBTICTAG, s4
  CALL_MISSES 1, 24
  MISS_BEGIN
  JUMP_CHAIN 20
  MISS_END 20, 25
  CALL_MISSES 2, 26

  # every entry locked to an address that is never a target: nothing is
  # filled, so the call and both taken branches miss on every call. The
  # call misses at c0+1, li c0+4, addi c0+5, bnez c0+6 misses, addi c0+9,
  # bnez c0+10 misses, addi c0+13, bnez c0+14 falls through, ret c0+19 and
  # the read at c0+24.
  TAG_ALL 1
  CALL_MISSES 3, 27
  MISS_BEGIN
  TIME_BEGIN
  jal ra, loop_fn
  TIME_END 24, 28
  MISS_END 3, 29

  # one of them locked for the loop head fills on its first miss
  BTIC_LOCK 7, s4
  CALL_MISSES 2, 30
  CALL_MISSES 1, 31

  # unlocked again, the entries fill as before
  TAG_ALL 0
  CALL_MISSES 2, 32
  CALL_MISSES 0, 33
  CHECKS_DONE

loop_fn:
  li a3, 3
lock_target:
  addi a3, a3, -1
  bnez a3, lock_target
  ret

  .balign 8
btic_itcm_word:
  .word 0, 0

  .data
  .balign 8
btic_dtcm_word:
  .word 0, 0
