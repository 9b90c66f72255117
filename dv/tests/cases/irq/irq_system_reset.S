// rst_ni alone while B runs nested in A, with a level source held high and
// an edge pending below the current level. After the initializer the hart
// finds the controller at its reset values and runs the same traffic again.
// tb-args: +irq=300:1:1,301:1:0,330:2:1,331:2:0,350:3:1,360:4:1,361:4:0,700:3:0 +sys_reset_at=423
// tb-seeds: 1 2
#include "irq_core_reset.h"

  IRQ_CORE_RESET_BODY
