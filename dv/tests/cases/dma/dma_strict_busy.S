// Strict mode with the slave port asking for a TCM word in every cycle it can
// tb-args: +dma_traffic +dma_delay=0 +dma_ready=100
// tb-seeds: 1 2
#include "dma_program.h"

  TEST_BEGIN
  DMA_WORK 8, 2
  TEST_PASS

  DMA_BUFFERS
