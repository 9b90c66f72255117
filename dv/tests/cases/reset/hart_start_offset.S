// The interface specification numbers the edges from the first one that
// samples core_rst_ni high (edge 1) and starts cycle 0 at edge 4. The
// testbench counts its cycles from edge 1, so cycle 0 is its cycle 3.
// tb-args: +start_offset=3
#include "reset_program.h"

  TEST_BEGIN
  RESET_WORK 1, 2
  TEST_PASS

  RESET_BUFFERS
