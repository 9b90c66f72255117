// Boot by DMA: the image goes in through the slave port while the hart is
// held in reset, and the hart's DTCM buffer is read back through it at the end
// tb-args: +dma_boot +dma_delay=2 +dma_readback=@dma_dtcm_buffer:40
// tb-seeds: 1 2
#include "dma_program.h"

  TEST_BEGIN
  DMA_WORK 2, 2
  TEST_PASS

  DMA_BUFFERS
