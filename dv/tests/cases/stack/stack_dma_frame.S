// A slave write into a frame while the take writes it. A partial write to
// the upper half of DW9 (the word the mret ignores) is offered in w+1,
// while the frame's own writes have the DTCM, so it must land after DW9 and
// keep its lower half. The mret then restores the thread's fcsr from that
// lower half, and the memory compare at the end expects the slave's data
// in the upper half.
// tb-args: +irq=600:1:1,601:1:0 +dma_dtcm_write=605:80107fe8:@dma_data:1:f0
#include "stack.h"

#define SEED_T 0x0B000000
#define FCSR_T 0x6E
#define M_TOP 0x80107FF0

  TEST_BEGIN
  IRQ_INIT vectors
  csrsi MIRQTRIG0, 2
  li t0, 0x50
  csrw MIRQPRIO0, t0
  csrsi MIRQEN0, 2
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN
  li t0, FCSR_T
  csrw CSR_FCSR, t0
  li s1, M_TOP
  CHECK_REG sp, s1, 2
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
1:
  lw s3, 0(s2)
  beqz s3, 1b

  CHECK_FRAME_REGS SEED_T, 3
  CHECK_REG sp, s1, 4
  csrr s3, CSR_FCSR
  SCHECK s3, FCSR_T, 5
  TEST_PASS

  // Waits until the slave write is done, then returns without touching
  // DW9's upper half, which the model does not know
  .balign 8
handler:
  csrr t0, mcycle
  addi t0, t0, 100
2:
  csrr t1, mcycle
  bltu t1, t0, 2b
  CHECK_WORD sp, FR_FCSR, FCSR_T, 10
  li t0, 1
  sw t0, 0(s2)
  FILL_FRAME_REGS 0xBAD00000
  csrwi CSR_FCSR, 0
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  // Slave data: only the upper half goes in
  .balign 8
dma_data:
  .word 0xFFFFFFFF, 0xD0A0D0A0

  IRQ_LOG 2
