// A halt request raised during a core reset and held through its release
// halts the hart in cycle 0, before anything issues, with dpc at the boot
// address and cause 3. The resumed hart runs the program from the start.
// tb-args: +core_reset_at=300 +core_reset_len=8 +dbg=hold,r:dpc,r:dcsr,r:mcause,w:x10:2468ace0,r:x10,resume,ack
#include "../reset/reset_program.h"

  TEST_BEGIN
  RESET_WORK 4, 2
  TEST_PASS

  RESET_BUFFERS
