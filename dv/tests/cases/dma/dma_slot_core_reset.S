// Core reset in the middle of DMA bursts with slot mode on. The rerun starts
// in strict mode, so the start-up code runs with no slot cycles, and slot
// mode comes back only with the program's own write.
// tb-args: +dma_traffic +dma_delay=1 +slot_phase=random +core_reset_at=1500 +core_reset_len=20
// tb-seeds: 1 2 3 4
#include "dma_program.h"

  TEST_BEGIN
  csrr a0, CSR_MTCMARB
  CHECK_EQ a0, 0, 2
  SLOT_MODE_ON
  DMA_WORK 4, 10
  SLOT_MODE_OFF
  DMA_WORK 1, 20
  TEST_PASS

  DMA_BUFFERS
