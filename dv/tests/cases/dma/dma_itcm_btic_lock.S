// The slave port rewrites the loop head of a locked BTIC entry while the
// hart loops on it, in strict mode. The write flushes the entry, the next
// taken branch to the head misses and refills it, and the rest of the loop
// runs the new code. A second call then hits the refilled entry.
// tb-args: +slot_phase=5 +dma_itcm_write=120:@lock_target:@lock_new:1
#include "../btic/btic.h"

.option norvc

  TEST_BEGIN
  li s10, 0
  fence.i
  la s4, lock_target
  BTIC_LOCK 5, s4

  // the call, the head and the head again after the write miss
  li a3, 60
  li a4, 0
  MISS_BEGIN
  jal ra, loop_fn
  MISS_END 3, 10

  // iterations before the write add 1 and the others 256
  andi t0, a4, 255
  snez t0, t0
  RECORD t0, 1, 11
  srli t0, a4, 8
  snez t0, t0
  RECORD t0, 1, 12

  // only the call misses now, which the write flushed. The call issues in
  // c0+1, the nops in c0+4, the head with its pair in c0+5, ten passes of
  // two cycles, the last bnez falls through in c0+24 and ret in c0+29
  li a3, 10
  li a4, 0
  MISS_BEGIN
  TIME_BEGIN
  jal ra, loop_fn
  TIME_END 34, 13
  MISS_END 1, 14
  RECORD a4, 2560, 15
  CHECKS_DONE

  .balign 8
loop_fn:
  nop
  nop
lock_target:
  addi a4, a4, 1
  addi a3, a3, -1
  bnez a3, lock_target
  ret

  .balign 8
lock_new:
  addi a4, a4, 256
  addi a3, a3, -1
