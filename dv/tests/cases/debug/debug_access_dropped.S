// A register read raised in the first cycle in which the core reset is seen
// would be done as the hart enters reset, so it gets no done. Held through
// the reset, it is answered in cycle 1 with an error.
// tb-args: +core_reset_at=300 +core_reset_len=8 +dbg=halt:100,w:x10:13572468,rr:x10:0
#include "../reset/reset_program.h"

  TEST_BEGIN
  RESET_WORK 4, 2
  TEST_PASS

  RESET_BUFFERS
