// A core reset in the reads of a stacked mret, about five cycles in. The
// rerun must find the hart, and the sequencer with it, back at reset.
// tb-args: +irq=600:1:1,601:1:0 +core_reset_at=632
// tb-seeds: 1 2
#include "stack_reset.h"

  STACK_RESET_BODY
