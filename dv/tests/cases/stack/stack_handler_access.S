// A stacked handler whose first instruction accesses memory must wait for
// the frame: loads from DTCM, ITCM and a peripheral, then stores to each,
// each as the first instruction of its handler. The thread checks what the
// loads returned and what the stores left.
// tb-args: +periph_mem=40000000:40000fff +irq=600:1:1,601:1:0,800:2:1,801:2:0,1000:3:1,1001:3:0,1200:4:1,1201:4:0,1400:5:1,1401:5:0,1600:6:1,1601:6:0
#include "stack.h"

#define SEED_T 0x07000000
#define PERIPH_WORD 0x40000200
#define LOG_COUNT 0
#define LOG_VALUE 4

// Log the loaded value in t0 and return
.macro LOG_AND_RETURN
  lw t1, LOG_COUNT(s2)
  slli t2, t1, 2
  add t2, t2, s2
  sw t0, LOG_VALUE(t2)
  addi t1, t1, 1
  sw t1, LOG_COUNT(s2)
  mret
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 0x7e
  csrw MIRQTRIG0, t0
  li t0, 0x5555550
  csrw MIRQPRIO0, t0
  li t0, 0x7e
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN

  // s3 DTCM, s4 ITCM, s5 the peripheral, s6 the value the stores write
  la s3, dtcm_word
  la s4, itcm_word
  li s5, PERIPH_WORD
  li t0, 0x0BADCAFE
  sw t0, 0(s5)
  li s6, 0x12345678
  mv s1, sp
  li s7, 6
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
1:
  lw s8, LOG_COUNT(s2)
  bne s8, s7, 1b

  CHECK_FRAME_REGS SEED_T, 2
  CHECK_REG sp, s1, 3
  lw s8, LOG_VALUE + 0(s2)
  SCHECK s8, 0xD7C3D7C3, 4
  lw s8, LOG_VALUE + 4(s2)
  SCHECK s8, 0x17C317C3, 5
  lw s8, LOG_VALUE + 8(s2)
  SCHECK s8, 0x0BADCAFE, 6
  lw s8, 0(s3)
  CHECK_REG s8, s6, 7
  lw s8, 0(s4)
  CHECK_REG s8, s6, 8
  lw s8, 0(s5)
  CHECK_REG s8, s6, 9
  TEST_PASS

  .balign 8
load_dtcm:
  lw t0, 0(s3)
  LOG_AND_RETURN

  .balign 8
load_itcm:
  lw t0, 0(s4)
  LOG_AND_RETURN

  .balign 8
load_periph:
  lw t0, 0(s5)
  LOG_AND_RETURN

  .balign 8
store_dtcm:
  sw s6, 0(s3)
  LOG_AND_RETURN

  .balign 8
store_itcm:
  sw s6, 0(s4)
  LOG_AND_RETURN

  .balign 8
store_periph:
  sw s6, 0(s5)
  LOG_AND_RETURN

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, load_dtcm, load_itcm, load_periph, store_dtcm, store_itcm, store_periph

  .balign 8
itcm_word:
  .word 0x17C317C3, 0

  .section .data
  .balign 8
dtcm_word:
  .word 0xD7C3D7C3, 0

  IRQ_LOG 8
