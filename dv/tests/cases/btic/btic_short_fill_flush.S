# A miss whose target issues and then flushes the BTIC itself, with a store
# into ITCM or fence.i in the target's first 16 bytes. The target issued
# before the flush, so the miss counted: the flush clears the entry's valid
# bit but the round-robin pointer has moved on, and the next miss takes the
# entry after it. Every entry is read back through mbtictag after each step.
#include "btic.h"

# Read every entry's tag, valid and lock bits; the model checks each read
.macro READ_ALL
  li t0, 0
  li t1, 16
3:
  csrw CSR_MBTICSEL, t0
  csrr t2, CSR_MBTICTAG
  addi t0, t0, 1
  bne t0, t1, 3b
.endm

TEST_BEGIN
  li s10, 0
  la s5, itcm_word
  fence.i

  # store as the target's first instruction, then after one instruction
  jal ra, fn_store_first
  jal ra, fn_plain_a
  READ_ALL
  jal ra, fn_store_second
  jal ra, fn_plain_b
  READ_ALL

  # fence.i as the target's first instruction, then after one instruction
  jal ra, fn_fence_first
  jal ra, fn_plain_c
  READ_ALL
  jal ra, fn_fence_second
  jal ra, fn_plain_d
  READ_ALL

  # a branch back to a target that flushes, twice round
  li a3, 2
  MISS_BEGIN
1:
  sh zero, 0(s5)
  addi a3, a3, -1
  bnez a3, 1b
  MISS_END 1, 10
  READ_ALL
  CHECKS_DONE

  .balign 8
fn_store_first:
  sh zero, 0(s5)
  ret
  .balign 8
fn_store_second:
  addi a0, a0, 1
  sh zero, 2(s5)
  ret
  .balign 8
fn_fence_first:
  fence.i
  ret
  .balign 8
fn_fence_second:
  addi a0, a0, 1
  fence.i
  ret
  .balign 8
fn_plain_a:
  ret
  .balign 8
fn_plain_b:
  ret
  .balign 8
fn_plain_c:
  ret
  .balign 8
fn_plain_d:
  ret

  .balign 8
itcm_word:
  .word 0, 0
