// System reset in the middle of DMA bursts. Bursts are offered from the
// first cycle after each rst_ni release and must wait for the initializer.
// tb-args: +dma_traffic +dma_early +dma_delay=1 +sys_reset_at=1500
// tb-seeds: 1 2
#include "dma_program.h"

  TEST_BEGIN
  DMA_WORK 4, 2
  TEST_PASS

  DMA_BUFFERS
