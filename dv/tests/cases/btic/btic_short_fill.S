# Fills cut short by a redirect that leaves the transfer in place: a branch
# inside the target's first 16 bytes that is taken on the first pass and
# falls through on the others, a jalr at every halfword offset of the first
# 16 bytes, and an exception there. The target's first instruction issues
# before each redirect, so every fill counts and every later call hits, at
# the hit cost of the release rule however many bytes the fill collected.
#include "btic.h"

.macro TIMED_CALL fn, expected, misses, code
  MISS_BEGIN
  TIME_BEGIN
  jal ra, \fn
  TIME_END \expected, \code
  MISS_END \misses, \code + 1
.endm

# A function whose jalr lies \offset bytes after its entry, entry 8-aligned
.macro JALR_FN name, offset
  .balign 8
\name:
  .option push
  .option rvc
  .rept \offset / 2
  c.nop
  .endr
  .option pop
  jalr x0, 0(ra)
.endm

TEST_BEGIN
  li s10, 0
  TRAP_RECORD_ON
  fence.i

  # The branch is taken on the first call: the call misses at c0+1, addi
  # and bnez pair in c0+4, the mispredict sends ret to c0+9 and its jalr
  # cost puts the closing read at c0+14
  li a5, 1
  TIMED_CALL fn_branch, 14, 1, 10
  # Falling through on the next calls: the call hits (c0+2), addi with bnez
  # c0+2, the two dependent addi c0+3 and c0+4 with ret beside the second,
  # read c0+9
  li a5, 0
  TIMED_CALL fn_branch, 9, 0, 12
  TIMED_CALL fn_branch, 9, 0, 14
  # Taken again after hits: ret c0+7, read c0+12
  li a5, 1
  TIMED_CALL fn_branch, 12, 0, 16
  RECORD a0, 1 + 6 + 6 + 1, 18

  # A jalr at byte 0 to 14 of the target: the first call misses, the next
  # one hits and the c.nop pairs put the jalr in c0+2 to c0+5, the read
  # five cycles later
  .irp offset, 0, 2, 4, 6, 8, 10, 12, 14
  jal ra, jalr_\offset
  TIMED_CALL jalr_\offset, 7 + \offset / 4, 0, 20 + \offset
  .endr

  # An ecall in the target's first 16 bytes traps at WB, the handler steps
  # over it and returns into the function. The timed call hits and holds
  # the whole handler.
  jal ra, fn_trap
  TIMED_CALL fn_trap, 65, 0, 40
  jal ra, fn_trap
  la t0, ams_trap_log
  lw t1, AMS_LOG_COUNT(t0)
  RECORD t1, 3, 42
  RECORD a1, 9, 43
  CHECKS_DONE

  .balign 8
fn_branch:
  addi a0, a0, 1
  bnez a5, 1f
  addi a0, a0, 2
  addi a0, a0, 3
1:
  ret

  .irp offset, 0, 2, 4, 6, 8, 10, 12, 14
  JALR_FN jalr_\offset, \offset
  .endr

  .balign 8
fn_trap:
  addi a1, a1, 1
  ecall
  addi a1, a1, 2
  ret
