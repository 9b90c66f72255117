// Interrupts that end a waiting wfi in the slot of a slave write into ITCM.
// Source 1 pulses 16 times in each part, 61 cycles apart, so the take at
// C + 4 meets every phase of the slot counter once. In strict mode a full
// beat is presented in C + 2, a low-half beat in C - 14 (its write slot can
// fall on the take) and a high-half beat in C + 2 (its read slot can). Slot
// mode repeats the full beat. A take that holds the write slot commits the
// wfi in its own cycle and the write at C + 12 drops the handler's first
// instruction, which issues again four cycles later. A held read slot only
// freezes C + 12.
// tb-args: +slot_phase=random +irq=400:1:1,401:1:0,461:1:1,462:1:0,522:1:1,523:1:0,583:1:1,584:1:0,644:1:1,645:1:0,705:1:1,706:1:0,766:1:1,767:1:0,827:1:1,828:1:0,888:1:1,889:1:0,949:1:1,950:1:0,1010:1:1,1011:1:0,1071:1:1,1072:1:0,1132:1:1,1133:1:0,1193:1:1,1194:1:0,1254:1:1,1255:1:0,1315:1:1,1316:1:0,1500:1:1,1501:1:0,1561:1:1,1562:1:0,1622:1:1,1623:1:0,1683:1:1,1684:1:0,1744:1:1,1745:1:0,1805:1:1,1806:1:0,1866:1:1,1867:1:0,1927:1:1,1928:1:0,1988:1:1,1989:1:0,2049:1:1,2050:1:0,2110:1:1,2111:1:0,2171:1:1,2172:1:0,2232:1:1,2233:1:0,2293:1:1,2294:1:0,2354:1:1,2355:1:0,2415:1:1,2416:1:0,2600:1:1,2601:1:0,2661:1:1,2662:1:0,2722:1:1,2723:1:0,2783:1:1,2784:1:0,2844:1:1,2845:1:0,2905:1:1,2906:1:0,2966:1:1,2967:1:0,3027:1:1,3028:1:0,3088:1:1,3089:1:0,3149:1:1,3150:1:0,3210:1:1,3211:1:0,3271:1:1,3272:1:0,3332:1:1,3333:1:0,3393:1:1,3394:1:0,3454:1:1,3455:1:0,3515:1:1,3516:1:0,3700:1:1,3701:1:0,3761:1:1,3762:1:0,3822:1:1,3823:1:0,3883:1:1,3884:1:0,3944:1:1,3945:1:0,4005:1:1,4006:1:0,4066:1:1,4067:1:0,4127:1:1,4128:1:0,4188:1:1,4189:1:0,4249:1:1,4250:1:0,4310:1:1,4311:1:0,4371:1:1,4372:1:0,4432:1:1,4433:1:0,4493:1:1,4494:1:0,4554:1:1,4555:1:0,4615:1:1,4616:1:0 +dma_itcm_write=402:@full_target:@source_words:1,463:@full_target:@source_words:1,524:@full_target:@source_words:1,585:@full_target:@source_words:1,646:@full_target:@source_words:1,707:@full_target:@source_words:1,768:@full_target:@source_words:1,829:@full_target:@source_words:1,890:@full_target:@source_words:1,951:@full_target:@source_words:1,1012:@full_target:@source_words:1,1073:@full_target:@source_words:1,1134:@full_target:@source_words:1,1195:@full_target:@source_words:1,1256:@full_target:@source_words:1,1317:@full_target:@source_words:1,1486:@low_target:@source_words:1:0f,1547:@low_target:@source_words:1:0f,1608:@low_target:@source_words:1:0f,1669:@low_target:@source_words:1:0f,1730:@low_target:@source_words:1:0f,1791:@low_target:@source_words:1:0f,1852:@low_target:@source_words:1:0f,1913:@low_target:@source_words:1:0f,1974:@low_target:@source_words:1:0f,2035:@low_target:@source_words:1:0f,2096:@low_target:@source_words:1:0f,2157:@low_target:@source_words:1:0f,2218:@low_target:@source_words:1:0f,2279:@low_target:@source_words:1:0f,2340:@low_target:@source_words:1:0f,2401:@low_target:@source_words:1:0f,2602:@high_target:@source_words:1:f0,2663:@high_target:@source_words:1:f0,2724:@high_target:@source_words:1:f0,2785:@high_target:@source_words:1:f0,2846:@high_target:@source_words:1:f0,2907:@high_target:@source_words:1:f0,2968:@high_target:@source_words:1:f0,3029:@high_target:@source_words:1:f0,3090:@high_target:@source_words:1:f0,3151:@high_target:@source_words:1:f0,3212:@high_target:@source_words:1:f0,3273:@high_target:@source_words:1:f0,3334:@high_target:@source_words:1:f0,3395:@high_target:@source_words:1:f0,3456:@high_target:@source_words:1:f0,3517:@high_target:@source_words:1:f0,3702:@slot_target:@source_words:1,3763:@slot_target:@source_words:1,3824:@slot_target:@source_words:1,3885:@slot_target:@source_words:1,3946:@slot_target:@source_words:1,4007:@slot_target:@source_words:1,4068:@slot_target:@source_words:1,4129:@slot_target:@source_words:1,4190:@slot_target:@source_words:1,4251:@slot_target:@source_words:1,4312:@slot_target:@source_words:1,4373:@slot_target:@source_words:1,4434:@slot_target:@source_words:1,4495:@slot_target:@source_words:1,4556:@slot_target:@source_words:1,4617:@slot_target:@source_words:1
// tb-seeds: 1 2 3 4
#include "../irq/irq.h"

#define CSR_MTCMARB 0x7C8
#define PARTS 4
#define PULSES 16
#define ENTRIES (PARTS * PULSES)

// Log: count, then the handler's first mcycle read of each entry
#define LOG_COUNT 0
#define LOG_CYCLE 4

  TEST_BEGIN
  IRQ_INIT vectors

  // Source 1 edge-triggered at priority 5
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  csrsi mstatus, AMS_MSTATUS_MIE

  // Strict mode: full, low-half and high-half beats
  li s3, 3 * PULSES
1:
  wfi
  addi s3, s3, -1
  bnez s3, 1b

  // The last high-half beat may still wait for its write slot, so the mode
  // changes only once every strict-mode write has landed
  li t1, 3600
2:
  csrr t0, mcycle
  bltu t0, t1, 2b
  li t0, 1
  csrw CSR_MTCMARB, t0

  // Slot mode: full beats
  li s3, PULSES
3:
  wfi
  addi s3, s3, -1
  bnez s3, 3b
  csrci mstatus, AMS_MSTATUS_MIE
  csrw CSR_MTCMARB, zero

  // Every handler reads mcycle 14 to 21 cycles after its line change
  lw t3, LOG_COUNT(s2)
  CHECK_EQ t3, ENTRIES, 2
  la t0, line_cycles
  addi t1, s2, LOG_CYCLE
  li t2, ENTRIES
4:
  lw t3, 0(t0)
  lw t4, 0(t1)
  sub t4, t4, t3
  addi t4, t4, -IRQ_HANDLER_READ
  li t3, 7
  bleu t4, t3, 5f
  TEST_FAIL 3
5:
  addi t0, t0, 4
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 4b

  // What the beats left in ITCM
  la t0, full_target
  lw t1, 0(t0)
  CHECK_EQ t1, 0x5a5a0001, 4
  lw t1, 4(t0)
  CHECK_EQ t1, 0xa5a50002, 5
  la t0, low_target
  lw t1, 0(t0)
  CHECK_EQ t1, 0x5a5a0001, 6
  lw t1, 4(t0)
  CHECK_EQ t1, 0x11110000, 7
  la t0, high_target
  lw t1, 0(t0)
  CHECK_EQ t1, 0x22220000, 8
  lw t1, 4(t0)
  CHECK_EQ t1, 0xa5a50002, 9
  la t0, slot_target
  lw t1, 0(t0)
  CHECK_EQ t1, 0x5a5a0001, 10
  lw t1, 4(t0)
  CHECK_EQ t1, 0xa5a50002, 11
  TEST_PASS

  .balign 8
handler_1:
  csrr s4, mcycle
  lw s5, LOG_COUNT(s2)
  slli s6, s5, 2
  add s6, s6, s2
  sw s4, LOG_CYCLE(s6)
  addi s5, s5, 1
  sw s5, LOG_COUNT(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  // Words the slave port writes, and what it writes there
  .balign 8
full_target:
  .word 0, 0
low_target:
  .word 0, 0x11110000
high_target:
  .word 0x22220000, 0
slot_target:
  .word 0, 0
source_words:
  .word 0x5a5a0001, 0xa5a50002

  .section .rodata
  .balign 4
line_cycles:
  .irp base, 400, 1500, 2600, 3700
  .set k, 0
  .rept PULSES
  .word \base + 61 * k
  .set k, k + 1
  .endr
  .endr

  IRQ_LOG 1 + ENTRIES
