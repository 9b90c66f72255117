// A core reset while the hart is halted, with single step set in dcsr, a
// comparator armed on the entry of the program and dscratch0 written. The
// restarted hart runs without stepping and passes the armed address, and a
// later halt finds the debug CSRs at their reset values.
// tb-args: +core_reset_at=300 +core_reset_len=8 +dbg=halt:120,r:dpc,w:dcsr:7,r:dcsr,w:mbpaddr0:@debug_reset_entry,w:mbpctrl:11,r:mbpctrl,w:dscratch0:5a5a5a5a,idle:300,ack,halt:250,r:dcsr,r:dpc,r:mbpctrl,r:mbpaddr0,r:dscratch0,resume
#include "../reset/reset_program.h"

  TEST_BEGIN
debug_reset_entry:
  RESET_WORK 4, 2
  TEST_PASS

  RESET_BUFFERS
