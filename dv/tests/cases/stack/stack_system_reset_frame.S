// A system reset in the frame writes of a stacked entry, in w+5. The
// rerun must find the hart, and the sequencer with it, back at reset.
// tb-args: +irq=600:1:1,601:1:0 +sys_reset_at=612
// tb-seeds: 1 2
#include "stack_reset.h"

  STACK_RESET_BODY
