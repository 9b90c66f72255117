// Sixteen core resets in the middle of DMA bursts with slot mode on, one in
// each rerun and one cycle later each time
// tb-args: +dma_traffic +dma_delay=1 +slot_phase=random +core_reset_at=1500 +core_reset_more=1501,1502,1503,1504,1505,1506,1507,1508,1509,1510,1511,1512,1513,1514,1515
// tb-seeds: 1 2
#include "../dma/dma_program.h"

  TEST_BEGIN
  SLOT_MODE_ON
  DMA_WORK 4, 10
  SLOT_MODE_OFF
  DMA_WORK 1, 20
  TEST_PASS

  DMA_BUFFERS
