// Core reset in the middle of DMA bursts: the slave port runs on, and new
// bursts start in the first cycle after the release
// tb-args: +dma_traffic +dma_delay=1 +core_reset_at=1500 +core_reset_len=20
// tb-seeds: 1 2
#include "dma_program.h"

  TEST_BEGIN
  DMA_WORK 4, 2
  SLOT_MODE_ON
  DMA_WORK 2, 10
  TEST_PASS

  DMA_BUFFERS
