# mbtictag reads: tag bits 31:2, the valid bit in bit 1 and the lock bit in
# bit 0 of the entry that mbticsel selects. A tag write leaves the entry
# invalid, a fill makes it valid, a flush clears the valid bit and keeps tag
# and lock, and tag bit 1 does not read back. Every read is also compared
# with the model's program-order table, which covers the round-robin fills
# read at the end.
#include "btic.h"

# As RECORD, against a register
.macro RECORD_REG reg, expected, code
  sub t6, \reg, \expected
  snez t6, t6
  seqz t5, s10
  and t6, t6, t5
  neg t6, t6
  andi t6, t6, \code
  or s10, s10, t6
.endm

.macro JUMP_CHAIN count
  .rept \count
  j 2f
2:
  .endr
.endm

TEST_BEGIN
  li s10, 0
  la s4, lock_target
  andi s5, s4, -4
  fence.i

  # entry 5 locked for the loop head: tag and lock, not valid
  BTIC_LOCK 5, s4
  csrr t1, CSR_MBTICTAG
  ori t2, s5, 1
  RECORD_REG t1, t2, 10

  # the loop's backward branch fills it
  jal ra, loop_fn
  csrr t1, CSR_MBTICTAG
  ori t2, s5, 3
  RECORD_REG t1, t2, 11

  # a flush clears the valid bit only
  fence.i
  csrr t1, CSR_MBTICTAG
  ori t2, s5, 1
  RECORD_REG t1, t2, 12

  # an unlocked tag with bit 1 set reads back without it
  la s6, odd_target
  li t0, 6
  csrw CSR_MBTICSEL, t0
  csrw CSR_MBTICTAG, s6
  csrr t1, CSR_MBTICTAG
  andi t2, s6, -4
  RECORD_REG t1, t2, 13
  andi t3, s6, 2
  RECORD t3, 2, 14

  # 20 jumps fill the unlocked entries in round robin; read them all
  JUMP_CHAIN 20
  li t0, 0
  li t3, 16
  li a0, 0
3:
  csrw CSR_MBTICSEL, t0
  csrr t1, CSR_MBTICTAG
  andi t2, t1, 3
  add a0, a0, t2
  addi t0, t0, 1
  bne t0, t3, 3b
  # every unlocked entry valid, entry 5 locked and valid again after the
  # call below, so 15 entries read 2 and entry 5 reads 1 before it
  RECORD a0, 31, 15
  jal ra, loop_fn
  li t0, 5
  csrw CSR_MBTICSEL, t0
  csrr t1, CSR_MBTICTAG
  ori t2, s5, 3
  RECORD_REG t1, t2, 16
  CHECKS_DONE

loop_fn:
  li a3, 3
lock_target:
  addi a3, a3, -1
  bnez a3, lock_target
  ret

  .balign 4
  c.nop
odd_target:
  nop
