// Priority, ties and the threshold: sources pending together are served
// highest priority first and equal priorities lowest number first, through
// tail chains, and a source at the threshold waits until it drops
// tb-args: +irq=300:3:1,300:5:1,300:9:1,300:12:1,300:40:1,500:6:1,500:7:1
#include "irq.h"

// Log: count, then mirqid and mirqlevel of each entry
#define LOG_COUNT 0
#define LOG_ID 4
#define LOG_LEVEL 40

.macro CHECK_ENTRY n, id, level
  lw t3, LOG_ID + 4 * \n(s2)
  CHECK_EQ t3, \id, 10 + \n
  lw t3, LOG_LEVEL + 4 * \n(s2)
  CHECK_EQ t3, \level, 20 + \n
.endm

.macro WAIT_COUNT n
  li t2, \n
1:
  lw t1, LOG_COUNT(s2)
  bne t1, t2, 1b
.endm

  TEST_BEGIN
  IRQ_INIT vectors

  // Every source edge-triggered. Priorities: 3 at 6, 5 at 9, 6 at 3, 7 at
  // 4, 9 at 9, 12 at 4 and 40 at 9.
  li t0, -1
  csrw MIRQTRIG0, t0
  csrw MIRQTRIG1, t0
  li t0, 0x43906000
  csrw MIRQPRIO0, t0
  li t0, 0x00040090
  csrw MIRQPRIO1, t0
  li t0, 0x9
  csrw 0xBD5, t0
  li t0, 0x12e8
  csrw MIRQEN0, t0
  li t0, 0x100
  csrw MIRQEN1, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  // Five at once: 5, 9 and 40 tie at 9, then 3 at 6 and 12 at 4
  WAIT_COUNT 5
  CHECK_ENTRY 0, 5, 0x09
  CHECK_ENTRY 1, 9, 0x09
  CHECK_ENTRY 2, 40, 0x09
  CHECK_ENTRY 3, 3, 0x06
  CHECK_ENTRY 4, 12, 0x04

  // Threshold 3: source 7 (4) enters, source 6 (3) stays pending
  csrwi MIRQTHRESH, 3
  WAIT_COUNT 6
  CHECK_ENTRY 5, 7, 0x04
  li t4, 50
2:
  addi t4, t4, -1
  bnez t4, 2b
  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, 6, 3
  csrr t3, MIRQPEND0
  andi t3, t3, 0xc0
  CHECK_EQ t3, 0x40, 4

  // Threshold 2 lets it in
  csrwi MIRQTHRESH, 2
  WAIT_COUNT 7
  CHECK_ENTRY 6, 6, 0x03
  csrr t3, MIRQPEND0
  CHECK_EQ t3, 0, 5
  csrr t3, MIRQLEVEL
  CHECK_EQ t3, 0, 6
  TEST_PASS

  .balign 8
handler:
  csrr t3, MIRQID
  csrr t4, MIRQLEVEL
  lw t5, LOG_COUNT(s2)
  slli t6, t5, 2
  add t6, t6, s2
  sw t3, LOG_ID(t6)
  sw t4, LOG_LEVEL(t6)
  addi t5, t5, 1
  sw t5, LOG_COUNT(s2)
  mret

  .balign 4
vectors:
  .rept 64
  .word handler
  .endr

  IRQ_LOG 20
