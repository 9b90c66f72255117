// Bit 621 of the first main-side output delay flop, which carries the write
// bit of the peripheral request, flipped in cycle 267 while the main hart's
// load waits on the bus. The harts agree, but the compare sees the load of
// cycle 266 as a store with every other field equal, so the error rises in
// cycle 270 with the peripheral group.
// tb-args: +periph_mem=40000000:40000fff +lockstep_fault=lockstep_out:0:621:267 +lockstep_compare_fault=10:266 +lockstep_expect=10
#include "lockstep.h"

  TEST_BEGIN
  li s3, 0x40000100
  LS_WAIT 100
  lw t1, 0(s3)
  TEST_PASS
