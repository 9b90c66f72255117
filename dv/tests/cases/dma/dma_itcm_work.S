// Slave writes into ITCM beside fence.i, pending fills and divides, and a
// burst across commits, in strict mode, with read traffic on the slave port
// tb-args: +slot_phase=random +dma_traffic +dma_delay=1 +dma_itcm_write=80:@single_target:@single_source:1,130:@single_target:@single_source:1,180:@single_target:@single_source:1,250:@single_target:@single_source:1,300:@single_target:@single_source:1,345:@single_target:@single_source:1,400:@single_target:@single_source:1,445:@single_target:@single_source:1,490:@single_target:@single_source:1,570:@burst_target:@burst_source:4
// tb-seeds: 1 2 3 4
#include "dma_itcm_work.h"

  DMA_ITCM_WORK_BODY 0
