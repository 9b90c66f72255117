// Strict mode under DMA traffic: DTCM reads and writes and ITCM reads with
// random delays, bursts outside the map, and single and double errors in the
// DMA regions. None of it may move a commit.
// tb-args: +dma_traffic +dma_delay=2 +dma_decerr +dma_double=4 +dma_single=4 +dma_readback=@dma_dtcm_buffer:40
// tb-seeds: 1 2 3
#include "dma_program.h"

  TEST_BEGIN
  DMA_WORK 12, 2
  TEST_PASS

  DMA_BUFFERS
