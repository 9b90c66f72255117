// Register reads around a core reset while the hart is halted. A read raised
// in the cycle before the reset is seen is answered two cycles later with
// the register. A read held through the reset is answered in cycle 1 with
// an error, because the restarted hart is not halted.
// tb-args: +core_reset_at=300 +core_reset_len=8 +dbg=halt:100,w:x10:13572468,at:297,r:x10,rr:x10
#include "../reset/reset_program.h"

  TEST_BEGIN
  RESET_WORK 4, 2
  TEST_PASS

  RESET_BUFFERS
