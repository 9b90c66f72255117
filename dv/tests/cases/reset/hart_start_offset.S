// The two-flop synchronizer passes the core_rst_ni release at the second
// clock edge after it, and the hart's cycle 0 starts there. The testbench
// counts from the first edge, so cycle 0 is its cycle 1.
// tb-args: +start_offset=1
#include "reset_program.h"

  TEST_BEGIN
  RESET_WORK 1, 2
  TEST_PASS

  RESET_BUFFERS
