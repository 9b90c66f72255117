// Have-reset: high from the system reset, cleared by the acknowledge, set
// again by a core reset and cleared again; a register read held through the
// core reset is answered only after it
// tb-args: +core_reset_at=700 +core_reset_len=20 +dbg=at:30,ack,at:60,ack,r:x1,rr:x1,at:40,r:dcsr,at:200,ack
#include "../reset/reset_program.h"

  TEST_BEGIN
  RESET_WORK 4, 2
  TEST_PASS

  RESET_BUFFERS
