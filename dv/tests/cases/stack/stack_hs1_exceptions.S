// Exceptions inside a stacked handler, and a preemption with the enable
// cleared. The handler of source 1 takes an ecall, an ebreak and a
// breakpoint exception: none stacks, each moves FRAME into PFRAME and its
// plain mret copies PFRAME back. Then it clears the enable and sets MIE,
// source 2 preempts without a frame, and the handler's own mret still
// unstacks the thread, since FRAME is set.
// tb-args: +irq=600:1:1,601:1:0,1000:2:1,1001:2:0
#include "stack.h"

#define SEED_T 0x01000000
#define MBPADDR0 0x7E0
#define MBPCTRL 0x7E4

// Exception log: cause, value, pc and mstack at entry, and a count
#define EXC_CAUSE 0
#define EXC_TVAL 4
#define EXC_EPC 8
#define EXC_MSTACK 12
#define EXC_COUNT 16

#define LOG_DONE 0
#define LOG_B 4

.macro CHECK_EXC count, cause, epc_label, mstack_value, code
  la t0, exc_log
  lw t1, EXC_COUNT(t0)
  SCHECK t1, \count, \code
  lw t1, EXC_CAUSE(t0)
  SCHECK t1, \cause, \code + 1
  lw t1, EXC_EPC(t0)
  la t2, \epc_label
  CHECK_REG t1, t2, \code + 2
  lw t1, EXC_MSTACK(t0)
  SCHECK t1, \mstack_value, \code + 3
.endm

// After each exception's return: FRAME back from PFRAME, PFRAME kept, the
// level saved over by the exception and MIE from the handler's own
.macro CHECK_AFTER code
  csrr t0, MSTACK
  SCHECK t0, MSTACK_EN | MSTACK_FRAME | MSTACK_PFRAME, \code
  csrr t0, MIRQLEVEL
  SCHECK t0, 0x44, \code + 1
  csrr t0, mstatus
  andi t0, t0, AMS_MSTATUS_MIE
  SCHECK t0, 0, \code + 2
  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, \code + 3
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  la t0, exc_handler
  csrw mtvec, t0
  li t0, 6
  csrw MIRQTRIG0, t0
  li t0, 0x740
  csrw MIRQPRIO0, t0
  li t0, 6
  csrw MIRQEN0, t0
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN
  mv s1, sp
  csrsi mstatus, AMS_MSTATUS_MIE
  FILL_FRAME_REGS SEED_T
spin:
  lw s3, LOG_DONE(s2)
  beqz s3, spin
spin_end:

  CHECK_FRAME_REGS SEED_T, 2
  CHECK_REG sp, s1, 3
  csrr s3, MSTACK
  SCHECK s3, 0, 4
  csrr s3, MIRQLEVEL
  SCHECK s3, 0, 5
  csrr s3, mstatus
  li s4, AMS_MSTATUS_MPP | AMS_MSTATUS_MPIE | AMS_MSTATUS_MIE
  and s3, s3, s4
  SCHECK s3, AMS_MSTATUS_MPP | AMS_MSTATUS_MIE, 6
  lw s3, LOG_B(s2)
  SCHECK s3, 1, 7
  TEST_PASS

  .balign 8
handler_a:
  .option push
  .option norvc
at_ecall:
  ecall
  CHECK_EXC 1, 11, at_ecall, MSTACK_EN | MSTACK_PFRAME, 10
  CHECK_AFTER 14

at_ebreak:
  ebreak
  CHECK_EXC 2, 3, at_ebreak, MSTACK_EN | MSTACK_PFRAME, 20
  CHECK_AFTER 24

  la t0, at_breakpoint
  csrw MBPADDR0, t0
  csrwi MBPCTRL, 1
at_breakpoint:
  addi t3, t3, 1
  CHECK_EXC 3, 3, at_breakpoint, MSTACK_EN | MSTACK_PFRAME, 30
  la t0, exc_log
  lw t1, EXC_TVAL(t0)
  la t2, at_breakpoint
  CHECK_REG t1, t2, 34
  CHECK_AFTER 35
  .option pop

  // The frame is as the take wrote it, though mepc has moved on
  lw t0, FR_MEPC(sp)
  la t1, spin
  bltu t0, t1, 3f
  la t1, spin_end
  bltu t0, t1, 4f
3:
  TEST_FAIL 40
4:
  CHECK_WORD sp, FR_STATUS, STATUS_WORD(1, PRIV_M, 0, 0, 0, 0, 0, PRIV_M), 41
  CHECK_FRAME_WORDS sp, SEED_T, 42

  // Enable cleared: source 2 preempts without a frame
  csrci MSTACK, MSTACK_EN
  csrsi mstatus, AMS_MSTATUS_MIE
2:
  lw t0, LOG_B(s2)
  beqz t0, 2b
  csrci mstatus, AMS_MSTATUS_MIE
  csrr t0, MSTACK
  SCHECK t0, MSTACK_FRAME | MSTACK_PFRAME, 43
  addi t0, s1, -FRAME_BYTES
  CHECK_REG sp, t0, 44

  li t0, 1
  sw t0, LOG_DONE(s2)
  mret

  // Source 2, plain: s10 and s11 only
  .balign 8
handler_b:
  csrr s11, MSTACK
  SCHECK s11, MSTACK_PFRAME, 50
  addi s10, s1, -FRAME_BYTES
  CHECK_REG sp, s10, 51
  csrr s11, MIRQLEVEL
  SCHECK s11, 0x47, 52
  li s11, 1
  sw s11, LOG_B(s2)
  mret

  // Exceptions: log, step over the 4-byte instruction, comparator off
  .balign 4
exc_handler:
  la s10, exc_log
  csrr s11, mcause
  sw s11, EXC_CAUSE(s10)
  csrr s11, mtval
  sw s11, EXC_TVAL(s10)
  csrr s11, mepc
  sw s11, EXC_EPC(s10)
  addi s11, s11, 4
  csrw mepc, s11
  csrr s11, MSTACK
  sw s11, EXC_MSTACK(s10)
  lw s11, EXC_COUNT(s10)
  addi s11, s11, 1
  sw s11, EXC_COUNT(s10)
  csrw MBPCTRL, zero
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_a, handler_b

  .section .data
  .balign 8
exc_log:
  .space 20

  IRQ_LOG 2
