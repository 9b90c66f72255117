// One stacked entry and return from a thread with every frame field set to
// something other than its reset value: the handler checks x2, the frame
// and the CSRs after the take, clobbers every frame register and fcsr, and
// the thread checks them all back after the stacked mret.
// tb-args: +irq=600:1:1,601:1:0
#include "stack.h"

#define SEED 0x10203040
#define THREAD_FCSR 0x65
#define THREAD_LEVEL 0x31
#define LOG_DONE 0

  TEST_BEGIN
  IRQ_INIT vectors
  csrsi MIRQTRIG0, 2
  li t0, 0x50
  csrw MIRQPRIO0, t0
  csrsi MIRQEN0, 2

  // Thread state that the frame must carry: level 1 with 3 saved, PFRAME
  // set, MPIE set with MPP U, frm 3 with fflags 5
  li t0, THREAD_LEVEL
  csrw MIRQLEVEL, t0
  csrwi MSTACK, MSTACK_EN | MSTACK_PFRAME
  MSTATUS_KNOWN
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  li t0, AMS_MSTATUS_MPIE
  csrs mstatus, t0
  li t0, THREAD_FCSR
  csrw CSR_FCSR, t0
  li t0, 0x600DF00D
  csrw mscratch, t0
  mv s1, sp
  csrsi mstatus, AMS_MSTATUS_MIE

  FILL_FRAME_REGS SEED
spin:
  lw s3, LOG_DONE(s2)
  beqz s3, spin
spin_end:

  // Everything back as the thread left it
  CHECK_FRAME_REGS SEED, 2
  CHECK_REG sp, s1, 3
  csrr s4, CSR_FCSR
  SCHECK s4, THREAD_FCSR, 4
  csrr s4, MSTACK
  SCHECK s4, MSTACK_EN | MSTACK_PFRAME, 5
  csrr s4, MIRQLEVEL
  SCHECK s4, THREAD_LEVEL, 6
  csrr s4, mstatus
  li s5, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE | AMS_MSTATUS_MIE
  and s4, s4, s5
  SCHECK s4, AMS_MSTATUS_MPIE | AMS_MSTATUS_MIE, 7
  csrr s4, mscratch
  SCHECK s4, 0x600DF00D, 8
  TEST_PASS

  .balign 8
handler:
  // Registers as the thread left them, x2 moved down by one frame
  CHECK_FRAME_REGS SEED, 10
  addi s4, s1, -FRAME_BYTES
  CHECK_REG sp, s4, 11

  // Frame contents
  CHECK_FRAME_MEPC sp, 12
  lw t0, FR_MEPC(sp)
  la t1, spin
  bltu t0, t1, 1f
  la t1, spin_end
  bltu t0, t1, 2f
1:
  TEST_FAIL 13
2:
  CHECK_WORD sp, FR_STATUS, STATUS_WORD(1, PRIV_M, 1, 3, 0, 1, 1, PRIV_U), 14
  CHECK_FRAME_WORDS sp, SEED, 15
  CHECK_WORD sp, FR_FCSR, THREAD_FCSR, 16

  // CSRs after the take
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN | MSTACK_FRAME, 17
  csrr t0, MIRQLEVEL
  SCHECK t0, 0x15, 18
  csrr t0, mstatus
  li t1, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE | AMS_MSTATUS_MIE
  and t0, t0, t1
  SCHECK t0, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE, 19
  csrr t0, mscratch
  SCHECK t0, 0x600DF00D, 20
  csrr t0, mcause
  SCHECK t0, MCAUSE_EXTERNAL, 21

  // Clobber what the return must restore
  FILL_FRAME_REGS 0xBAD00000
  csrwi CSR_FCSR, 0x1F
  li t0, AMS_MSTATUS_MPIE
  csrc mstatus, t0
  csrwi MIRQLEVEL, 0x7
  li t0, 1
  sw t0, LOG_DONE(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  IRQ_LOG 2
