// Slot mode with the hart storing to the low half of one DTCM word in a tight
// loop while the DMA master writes partial beats into its high half. Every
// beat must finish within the bound of the slot rule, and the word ends with
// the hart's last store and the master's last beat.
// tb-args: +dma_traffic +dma_delay=4 +dma_merge=@merge_word +dma_readback=@merge_word:1
// tb-seeds: 1 2 3
#include "dma_program.h"

  TEST_BEGIN
  SLOT_MODE_ON
  la a0, merge_word
  li t0, 0
  li t1, 3000
1:
  sw t0, 0(a0)
  addi t0, t0, 1
  sh t0, 2(a0)
  bne t0, t1, 1b

  lw t2, 0(a0)
  li t3, (3000 << 16) | 2999
  CHECK_REG t2, t3, 2
  TEST_PASS

  .section .bss
  .balign 8
  .globl merge_word
merge_word:
  .space 8
