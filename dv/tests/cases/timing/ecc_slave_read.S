// Words with a corrected error that only the slave port reads, after the
// program: the read corrects them and queues their scrubs, which the final
// memory compare checks. Nothing reads them while the program runs, so the
// captures and the count stay clear.
// tb-args: +flip=@slave_dtcm:12,@slave_itcm:68 +dma_readback=@slave_dtcm:1,@slave_itcm:1
#include "ecc.h"

  TEST_BEGIN
  ECC_READ
  TEST_PASS

  .section .rodata
  .balign 8
  .skip 256
slave_itcm:
  .word 0x2468ace0, 0x13579bdf

  .data
  .balign 8
slave_dtcm:
  .word 0xcafef00d, 0x0badf00d
