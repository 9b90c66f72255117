// Debug around stacking. A halt requested two cycles after a stacked take
// is held back until the frame check cycle has passed, and the handler then
// finds its whole frame. The handler later stops at an ebreak with source 2
// waiting, and the debugger single-steps its stacked mret: the mret reads
// the frame, commits and halts without chaining, and source 2 enters with a
// new frame after the resume.
// tb-args: +irq=700:1:1,701:1:0,900:2:1,901:2:0 +dbg=halt:706,r:dpc,r:x2,r:7c9,r:mepc,r:mcause,r:x1,r:x5,r:bc7,w:dcsr:8003,resume,wait,r:dpc,r:x2,w:dpc:@step_mret,w:dcsr:8007,resume,wait,r:dpc,r:x2,r:7c9,r:x1,r:x31,r:mstatus,r:bc7,r:mscratch,w:dcsr:8003,resume
#include "stack.h"

#define SEED_T 0x08000000
#define SEED_H 0x08800000
#define FCSR_T 0x5B

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x350
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN
  li t0, FCSR_T
  csrw CSR_FCSR, t0
  mv s1, sp
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
spin:
  lw s3, 4(s2)
  beqz s3, spin
spin_end:

  CHECK_FRAME_REGS SEED_T, 2
  CHECK_REG sp, s1, 3
  csrr s3, CSR_FCSR
  SCHECK s3, FCSR_T, 4
  csrr s3, MSTACK
  SCHECK s3, MSTACK_EN, 5
  csrr s3, MIRQLEVEL
  SCHECK s3, 0, 6
  lw s3, 0(s2)
  SCHECK s3, 1, 7
  TEST_PASS

  // Source 1: the whole frame is there after the held-back halt
  .balign 8
handler_1:
  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, 10
  CHECK_FRAME_MEPC sp, 11
  CHECK_WORD sp, FR_STATUS, STATUS_WORD(1, PRIV_M, 0, 0, 0, 0, 0, PRIV_M), 12
  CHECK_FRAME_WORDS sp, SEED_T, 13
  CHECK_WORD sp, FR_FCSR, FCSR_T, 14
  li t0, 1
  sw t0, 0(s2)

  // Stop with source 2 waiting; the debugger steps the mret
  FILL_FRAME_REGS SEED_H
  csrwi CSR_FCSR, 0
1:
  csrr s3, MIRQPEND0
  andi s3, s3, 4
  beqz s3, 1b
  ebreak
step_mret:
  mret

  // Source 2: a new frame from the thread after the step
  .balign 8
handler_2:
  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, 20
  CHECK_FRAME_WORDS sp, SEED_T, 21
  CHECK_WORD sp, FR_FCSR, FCSR_T, 22
  lw t0, FR_MEPC(sp)
  la t1, spin
  bltu t0, t1, 2f
  la t1, spin_end
  bltu t0, t1, 3f
2:
  TEST_FAIL 23
3:
  li t0, 1
  sw t0, 4(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1, handler_2

  IRQ_LOG 2
