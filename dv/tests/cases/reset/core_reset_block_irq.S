// Sixteen core resets through the entry of source 1 and the start of its
// handler, one in each rerun and one cycle later each time
// tb-args: +irq=300:1:1,301:1:0,330:2:1,331:2:0,350:3:1,360:4:1,361:4:0,700:3:0 +core_reset_at=300 +core_reset_more=301,302,303,304,305,306,307,308,309,310,311,312,313,314,315
#include "../irq/irq_core_reset.h"

  IRQ_CORE_RESET_BODY
