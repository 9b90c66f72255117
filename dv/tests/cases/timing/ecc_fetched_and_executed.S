// A double-bit ITCM error in a packet that is executed: instruction access
// fault with mtval at the faulting halfword
// tb-args: +double=@bad_target,@bad_upper
#include "timing.h"

  TEST_BEGIN
  T_SETUP
  la t0, ecc_handler
  csrw mtvec, t0

  // Jump into the bad packet: the jal costs 2, the faulting instruction
  // issues alone and traps in WB
  la s7, 1f
  la s6, bad_target
  li s4, 11
  li s8, 0x10
  T_START
  j bad_target
  TEST_FAIL 0x13
1:

  // A 32-bit instruction at offset 6 whose upper half lies in the bad
  // packet: mtval is pc + 2. It is addi a0, a0, 1, written in halves so
  // that the second half carries a label.
  la s7, 1f
  la s6, split_instr
  addi s6, s6, 2
  li s4, 11
  li s8, 0x20
  T_START
  j split_instr
  TEST_FAIL 0x23
1:

  TEST_PASS

  .balign 8
bad_target:
  addi a0, a0, 1
  addi a0, a0, 1
  TEST_FAIL 0x30

  .balign 8
  c.nop
  c.nop
  c.nop
split_instr:
  .2byte 0x0513
bad_upper:
  .2byte 0x0015
  TEST_FAIL 0x31

  .balign 8
ecc_handler:
  csrr s1, mcycle
  sub s1, s1, s0
  bne s1, s4, ecc_fail
  addi s8, s8, 1
  csrr t0, mcause
  li t1, 1
  bne t0, t1, ecc_fail
  addi s8, s8, 1
  csrr t0, mtval
  bne t0, s6, ecc_fail
  addi s8, s8, 1
  csrr t0, mepc
  la t1, bad_target
  beq t0, t1, 1f
  la t1, split_instr
  bne t0, t1, ecc_fail
1:
  csrw mepc, s7
  mret

ecc_fail:
  la t5, tohost
  sw s8, 0(t5)
1:
  j 1b

  T_BUFFERS
