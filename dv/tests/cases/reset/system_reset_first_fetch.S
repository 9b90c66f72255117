// The hart leaves reset with rst_ni, so its first fetch falls in the first
// cycle after the initializer, both at power-up and after a system reset in
// the middle of the program
// tb-args: +preload +sys_reset_at=5000
#include "reset_program.h"

  TEST_BEGIN
  RESET_WORK 2, 2
  TEST_PASS

  RESET_BUFFERS
