// Entry takes 10 cycles from cycle 0 to the handler's first instruction in
// EX, with the handler at every halfword offset of a fetch packet
// tb-args: +irq=300:1:1,360:2:1,420:3:1,480:4:1
#include "irq.h"

// Line changes of the tb-args line
#define AT1 300
#define AT2 360
#define AT3 420
#define AT4 480

// Log: count, then the mcycle, mirqid and mcause seen by each handler
#define LOG_COUNT 0
#define LOG_CYCLE 4
#define LOG_ID 20
#define LOG_CAUSE 36

  TEST_BEGIN
  IRQ_INIT vectors

  // Sources 1 to 4: rising edge, priority 5
  li t0, 0x1e
  csrw MIRQTRIG0, t0
  li t0, 0x55550
  csrw MIRQPRIO0, t0
  li t0, 0x1e
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  // Spin until all four handlers have run
  li t2, 4
1:
  lw t1, LOG_COUNT(s2)
  bne t1, t2, 1b

  lw t3, LOG_CYCLE + 0(s2)
  CHECK_EQ t3, AT1 + IRQ_HANDLER_READ, 2
  lw t3, LOG_CYCLE + 4(s2)
  CHECK_EQ t3, AT2 + IRQ_HANDLER_READ, 3
  lw t3, LOG_CYCLE + 8(s2)
  CHECK_EQ t3, AT3 + IRQ_HANDLER_READ, 4
  lw t3, LOG_CYCLE + 12(s2)
  CHECK_EQ t3, AT4 + IRQ_HANDLER_READ, 5

  lw t3, LOG_ID + 0(s2)
  CHECK_EQ t3, 1, 6
  lw t3, LOG_ID + 12(s2)
  CHECK_EQ t3, 4, 7
  lw t3, LOG_CAUSE + 4(s2)
  CHECK_EQ t3, MCAUSE_EXTERNAL, 8

  // Every level went back to 0
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0x00, 9
  TEST_PASS

// Handler k logs into slot k - 1; the first instruction is a 32-bit csrr,
// which spans two packets at offset 6
.macro HANDLER slot
  csrr t3, mcycle
  sw t3, LOG_CYCLE + 4 * \slot(s2)
  csrr t3, MIRQID
  sw t3, LOG_ID + 4 * \slot(s2)
  csrr t3, mcause
  sw t3, LOG_CAUSE + 4 * \slot(s2)
  lw t3, LOG_COUNT(s2)
  addi t3, t3, 1
  sw t3, LOG_COUNT(s2)
  mret
.endm

  AT_OFFSET 0
handler_1:
  HANDLER 0
  AT_OFFSET 2
handler_2:
  HANDLER 1
  AT_OFFSET 4
handler_3:
  HANDLER 2
  AT_OFFSET 6
handler_4:
  HANDLER 3

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1, handler_2, handler_3, handler_4

  IRQ_LOG 16
