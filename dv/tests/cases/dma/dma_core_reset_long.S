// Long core reset in the middle of DMA bursts: the open bursts finish while
// the hart is in reset, and new ones are taken in the first cycle after the
// release
// tb-args: +dma_traffic +dma_delay=1 +core_reset_at=2500 +core_reset_len=400
// tb-seeds: 1 2
#include "dma_program.h"

  TEST_BEGIN
  DMA_WORK 4, 2
  TEST_PASS

  DMA_BUFFERS
