// Slot mode switched on and off under DMA traffic. The model knows the slot
// counter's phase, so every commit is checked with the freeze of each slot.
// tb-args: +dma_traffic +dma_delay=1 +slot_phase=random
// tb-seeds: 1 2 3 4
#include "dma_program.h"

  TEST_BEGIN
  DMA_WORK 2, 2
  SLOT_MODE_ON
  DMA_WORK 4, 10
  SLOT_MODE_OFF
  DMA_WORK 1, 20
  SLOT_MODE_ON
  DMA_WORK 2, 30
  TEST_PASS

  DMA_BUFFERS
