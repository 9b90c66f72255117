// A core reset inside the entry of source 1: the take is in cycle 304 and
// the reset asserts in cycle 306, before the handler issues
// tb-args: +irq=300:1:1,301:1:0,330:2:1,331:2:0,350:3:1,360:4:1,361:4:0,700:3:0 +core_reset_at=309
// tb-seeds: 1 2
#include "irq_core_reset.h"

  IRQ_CORE_RESET_BODY
