// Misaligned peripheral accesses trap as misaligned without going out on
// the bus, so they cost no latency
// tb-args: +periph_mem=40000000:40000fff +periph_slverr=40001000:400010ff +periph_decerr=40000f00:40000fff +periph_latency=10
#include "periph.h"

  TEST_BEGIN
  TRAP_RECORD_ON
  P_SETUP
  li a0, 0x5555
  li a1, 0x12345678
  sw a1, 0(s1)

  lh a0, 1(s1)
  EXPECT_TRAP 4, PERIPH_MEM + 1, 2
  lhu a0, 3(s1)
  EXPECT_TRAP 4, PERIPH_MEM + 3, 3
  lw a0, 2(s1)
  EXPECT_TRAP 4, PERIPH_MEM + 2, 4
  lw a0, 1(s5)
  EXPECT_TRAP 4, PERIPH_UNMAPPED + 1, 5
  CHECK_EQ a0, 0x5555, 6
  sh a1, 5(s1)
  EXPECT_TRAP 6, PERIPH_MEM + 5, 7
  sw a1, 6(s1)
  EXPECT_TRAP 6, PERIPH_MEM + 6, 8
  sw a1, 3(s3)
  EXPECT_TRAP 6, PERIPH_SLVERR + 3, 9

  // Nothing was written
  lw a0, 4(s1)
  CHECK_EQ a0, 0, 10
  lw a0, 0(s1)
  CHECK_EQ a0, 0x12345678, 11

  // The handler's first instruction issues four cycles after the WB cycle
  SET_TRAP timed_handler
  P_START
  lw a0, 2(s1)
  CHECK_EQ t3, 8, 12
  P_START
  sh a1, 1(s4)
  CHECK_EQ t3, 8, 13

  // An aligned access right behind goes out and stalls as usual
  P_START
  lh a0, 1(s1)
  CHECK_EQ t3, 8, 14
  P_START
  lh a0, 2(s1)
  P_CHECK 2 + 10 + 1, 15
  CHECK_EQ a0, 0x1234, 16
  TEST_PASS

  .balign 4
timed_handler:
  csrr t3, mcycle
  sub t3, t3, s0
  csrr t4, mepc
  addi t4, t4, 4
  csrw mepc, t4
  mret

  P_BUFFERS
