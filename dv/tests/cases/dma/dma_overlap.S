// Read bursts over words that the open write burst is writing, which the
// slave port may serve in either order: every read beat must show the word
// before the write burst or after one of its beats
// tb-args: +dma_traffic +dma_overlap +dma_delay=2 +dma_double=4
// tb-seeds: 1 2
#include "dma_program.h"

  TEST_BEGIN
  DMA_WORK 8, 2
  TEST_PASS

  DMA_BUFFERS
