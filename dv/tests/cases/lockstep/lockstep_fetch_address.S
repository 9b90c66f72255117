// A bit of the IF1 fetch address flipped in the checker hart while fetch
// streams through straight-line code: the next fetch request of the checker
// hart goes to another packet
// tb-args: +lockstep_fault=if1_addr:1:6:120 +lockstep_expect=01
#include "lockstep.h"

  TEST_BEGIN
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  LS_STREAM 64
  TEST_PASS
