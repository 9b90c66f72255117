// Held slot against a core reset whose first blocked cycle is 314
// tb-args: +slot_phase=0 +irq=312:1:1,313:1:0 +dma_itcm_write=310:@held_target:@held_source:1 +held_slot_irq=312 +core_reset_at=315 +core_reset_len=20
#include "core_reset_block.h"

  HELD_SLOT_BODY
