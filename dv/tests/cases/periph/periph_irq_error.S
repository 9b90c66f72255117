// An interrupt whose take falls while a faulting peripheral load holds WB:
// in the cycle after the response the interrupt and the access fault meet,
// the interrupt wins and the load does not commit. It goes out again after the
// handler returns and then traps. A line change in cycle C is taken in
// C + 4, and the load first reaches WB in cycle 202.
// tb-args: +periph_mem=40000000:40000fff +periph_slverr=40001000:400010ff +periph_latency=12 +irq=203:1:1,206:1:0
#include "periph.h"

#define MIRQEN0 0xBC0
#define MIRQTRIG0 0xBC4
#define MIRQVEC 0xBC8
#define MIRQPRIO0 0xBD0
#define MIE_MEIE 0x800

  TEST_BEGIN
  P_SETUP
  li s9, 0
  li a0, 0x5555
  la t0, vectors
  csrw MIRQVEC, t0
  li t0, MIE_MEIE
  csrw mie, t0
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  TRAP_RECORD_ON
  csrsi mstatus, AMS_MSTATUS_MIE

  li t0, 40
1:
  addi t0, t0, -1
  bnez t0, 1b

load:
  lw a0, 0(s3)
  addi a2, a0, 1

  // The handler ran first and saw the load not done, then the load trapped
  CHECK_EQ s9, 1, 2
  la t0, load
  CHECK_REG s7, t0, 3
  CHECK_EQ s8, 0x5555, 4
  EXPECT_TRAP 5, PERIPH_SLVERR, 5
  CHECK_TRAP_EPC load, 6
  CHECK_EQ a0, 0x5555, 7
  TEST_PASS

  .balign 4
handler:
  csrr s7, mepc
  mv s8, a0
  addi s9, s9, 1
  mret

irq_unexpected:
  TEST_FAIL 0x200

  .balign 4
vectors:
  .word irq_unexpected, handler

  P_BUFFERS
