// A chain during a stacked mret that is due to fault: A's handler leaves x2
// 8 bytes off the grid, so its mret faults in m+2 unless B chains first,
// and a chain in m+2 wins over the fault. B's arrival is swept from
// outside. Whichever runs, the fault handler unstacks the thread's frame.
// tb-args: +irq=300:1:1,310:1:0,322:2:1,332:2:0
#include "stack.h"

  TEST_BEGIN
  IRQ_INIT vectors
  SET_TRAP fault
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x230
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  mv s5, sp
  li s3, 0
  li s6, 0
  FRAME_PATTERN
  csrsi mstatus, AMS_MSTATUS_MIE
wait:
  beqz s3, wait
  FRAME_PATTERN_CHECK 10
  CHECK_REG sp, s5, 30
  csrr s9, MSTACK
  CHECK_IS s9, MSTACK_EN, 31
  TEST_PASS

  // A: clobber and return from a bad x2
  .balign 8
handler_a:
  FRAME_CLOBBER
  addi sp, sp, 8
  mret

  // B: chained on A's bad x2, so its own mret faults
  .balign 8
handler_b:
  li s6, 1
  mret

  // The fault of either mret: back to the thread through its frame
  .balign 4
fault:
  csrr s9, mcause
  CHECK_IS s9, 5, 40
  addi sp, s5, -FRAME_BYTES
  csrsi MSTACK, MSTACK_FRAME
  csrwi MIRQLEVEL, 0
  li s3, 1
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b

  IRQ_LOG 4
