// An interrupt taken in every cycle around an fdiv.s and an fsqrt.s: the
// running op is abandoned, leaves no flag and issues again after the mret,
// from scratch. The entry keeps its 10 cycles.
// tb-args: +irq=400:0:1,401:0:0,403:1:1,404:1:0,520:0:1,521:0:0,524:1:1,525:1:0,640:0:1,641:0:0,645:1:1,646:1:0,760:0:1,761:0:0,766:1:1,767:1:0,880:0:1,881:0:0,887:1:1,888:1:0,1000:0:1,1001:0:0,1008:1:1,1009:1:0,1120:0:1,1121:0:0,1129:1:1,1130:1:0,1240:0:1,1241:0:0,1250:1:1,1251:1:0,1360:0:1,1361:0:0,1371:1:1,1372:1:0,1480:0:1,1481:0:0,1492:1:1,1493:1:0,1600:0:1,1601:0:0,1613:1:1,1614:1:0,1720:0:1,1721:0:0,1734:1:1,1735:1:0,1840:0:1,1841:0:0,1855:1:1,1856:1:0,1960:0:1,1961:0:0,1976:1:1,1977:1:0,2080:0:1,2081:0:0,2097:1:1,2098:1:0,2200:0:1,2201:0:0,2218:1:1,2219:1:0,2320:0:1,2321:0:0,2339:1:1,2340:1:0,2440:0:1,2441:0:0,2460:1:1,2461:1:0,2560:0:1,2561:0:0,2581:1:1,2582:1:0,2680:0:1,2681:0:0,2702:1:1,2703:1:0,2800:0:1,2801:0:0,2823:1:1,2824:1:0,2920:0:1,2921:0:0,2944:1:1,2945:1:0,3040:0:1,3041:0:0,3065:1:1,3066:1:0,3160:0:1,3161:0:0,3186:1:1,3187:1:0,3280:0:1,3281:0:0,3283:1:1,3284:1:0,3400:0:1,3401:0:0,3404:1:1,3405:1:0,3520:0:1,3521:0:0,3525:1:1,3526:1:0,3640:0:1,3641:0:0,3646:1:1,3647:1:0,3760:0:1,3761:0:0,3767:1:1,3768:1:0,3880:0:1,3881:0:0,3888:1:1,3889:1:0,4000:0:1,4001:0:0,4009:1:1,4010:1:0,4120:0:1,4121:0:0,4130:1:1,4131:1:0,4240:0:1,4241:0:0,4251:1:1,4252:1:0,4360:0:1,4361:0:0,4372:1:1,4373:1:0,4480:0:1,4481:0:0,4493:1:1,4494:1:0,4600:0:1,4601:0:0,4614:1:1,4615:1:0,4720:0:1,4721:0:0,4735:1:1,4736:1:0,4840:0:1,4841:0:0,4856:1:1,4857:1:0,4960:0:1,4961:0:0,4977:1:1,4978:1:0,5080:0:1,5081:0:0,5098:1:1,5099:1:0,5200:0:1,5201:0:0,5219:1:1,5220:1:0,5320:0:1,5321:0:0,5340:1:1,5341:1:0,5440:0:1,5441:0:0,5461:1:1,5462:1:0,5560:0:1,5561:0:0,5582:1:1,5583:1:0,5680:0:1,5681:0:0,5703:1:1,5704:1:0,5800:0:1,5801:0:0,5824:1:1,5825:1:0,5920:0:1,5921:0:0,5945:1:1,5946:1:0,6040:0:1,6041:0:0,6066:1:1,6067:1:0
#include "../irq/irq.h"
#include "fpu.h"

// Sync pulse r comes in A = 400 + 120 r, source 1 changes in A + 3 + (r mod
// 24), so the take falls in A + 7 to A + 30. The op issues in A + 8 and
// commits in A + 26.
#define ROUNDS 24

// s4 counts entries. The handler uses s7 to s10 only, so that a take
// inside a check leaves it intact.
.macro SWEEP label, op:vararg
  li s3, ROUNDS
1:
  csrwi fflags, 0
  wfi
\label:
  \op
  csrr a3, fflags
  CHECK_EQ a3, FFLAGS_NX, 2
  CHECK_REG a0, s6, 3
  addi s3, s3, -1
  bnez s3, 1b
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  li t0, 2
  csrw MIRQTRIG0, t0
  li t0, 0x50
  csrw MIRQPRIO0, t0
  li t0, 2
  csrw MIRQEN0, t0
  SYNC_ENABLE
  csrsi mstatus, AMS_MSTATUS_MIE
  li s4, 0
  li a1, 0x3F800000
  li a2, 0x40400000
  li s6, 0x3EAAAAAB
  SWEEP divide_op, fdiv.s a0, a1, a2
  CHECK_EQ s4, ROUNDS, 4

  li a1, 0x40400000
  li s6, 0x3FDDB3D7
  SWEEP sqrt_op, fsqrt.s a0, a1
  CHECK_EQ s4, 2 * ROUNDS, 5
  TEST_PASS

// The handler sees no flag of the abandoned op, and the op's flag once it
// has committed. mepc is the op's pc exactly while it has not committed.
  .balign 8
handler_1:
  csrr s7, mcycle
  csrr s8, mepc
  csrr s9, fflags
  addi s4, s4, 1
  la s10, divide_op
  beq s8, s10, 1f
  la s10, sqrt_op
  beq s8, s10, 1f
  addi s10, s9, -FFLAGS_NX
  beqz s10, 2f
  TEST_FAIL 6
1:
  beqz s9, 2f
  TEST_FAIL 7
2:
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler_1

  IRQ_LOG 4
