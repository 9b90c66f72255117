// DMA traffic while the hart is held in reset, ITCM writes included, with
// errors and bursts outside the map, then the program runs under traffic
// tb-args: +dma_hold=30000 +dma_traffic +dma_delay=3 +dma_decerr +dma_double=6 +dma_single=6
// tb-seeds: 1 2
#include "dma_program.h"

  TEST_BEGIN
  DMA_WORK 2, 2
  TEST_PASS

  DMA_BUFFERS
