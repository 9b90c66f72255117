// Slave writes into ITCM while peripheral accesses wait for their response.
// A write whose slot finds an access in WB, in its first WB cycle or in the
// wait, does not drop it: the access and its partner commit after the
// response and the refetch leaves from there. A slot before the access
// reaches WB drops it as usual, and a strict-mode slot in the cycle after
// the response moves the commit on. The first half runs in strict mode, the
// second in slot mode, and a write is presented every 41 cycles.
// tb-args: +periph_mem=40000000:40000fff +periph_latency=12 +slot_phase=random +dma_itcm_write=200:@itcm_target:@itcm_source:1,241:@itcm_target:@itcm_source:1,282:@itcm_target:@itcm_source:1,323:@itcm_target:@itcm_source:1,364:@itcm_target:@itcm_source:1,405:@itcm_target:@itcm_source:1,446:@itcm_target:@itcm_source:1,487:@itcm_target:@itcm_source:1,528:@itcm_target:@itcm_source:1,569:@itcm_target:@itcm_source:1,610:@itcm_target:@itcm_source:1,651:@itcm_target:@itcm_source:1,692:@itcm_target:@itcm_source:1,733:@itcm_target:@itcm_source:1,774:@itcm_target:@itcm_source:1,815:@itcm_target:@itcm_source:1,856:@itcm_target:@itcm_source:1,897:@itcm_target:@itcm_source:1,938:@itcm_target:@itcm_source:1,979:@itcm_target:@itcm_source:1,1020:@itcm_target:@itcm_source:1,1061:@itcm_target:@itcm_source:1,1102:@itcm_target:@itcm_source:1,1143:@itcm_target:@itcm_source:1,1184:@itcm_target:@itcm_source:1,1225:@itcm_target:@itcm_source:1,1266:@itcm_target:@itcm_source:1,1307:@itcm_target:@itcm_source:1,1348:@itcm_target:@itcm_source:1,1389:@itcm_target:@itcm_source:1,1430:@itcm_target:@itcm_source:1,1471:@itcm_target:@itcm_source:1,1512:@itcm_target:@itcm_source:1,1553:@itcm_target:@itcm_source:1,1594:@itcm_target:@itcm_source:1,1635:@itcm_target:@itcm_source:1,1676:@itcm_target:@itcm_source:1,1717:@itcm_target:@itcm_source:1,1758:@itcm_target:@itcm_source:1,1799:@itcm_target:@itcm_source:1
// tb-seeds: 1 2 3 4
#include "ams_test.h"

.option norvc

#define CSR_MTCMARB 0x7C8
#define PERIPH_MEM 0x40000000

.macro PASSES count
  li s7, \count
1:
  sw s7, 0(s1)
  lw t1, 0(s1)
  add s6, s6, t1
  addi t2, s6, 1
  lw t3, 4(s1)
  add s6, s6, t3
  andi t5, s7, 3
2:
  addi t5, t5, -1
  bgez t5, 2b
  addi s7, s7, -1
  bnez s7, 1b
.endm

  TEST_BEGIN
  li s1, PERIPH_MEM
  li s6, 0
  PASSES 20
  li t0, 1
  csrw CSR_MTCMARB, t0
  PASSES 20
  csrw CSR_MTCMARB, zero
  CHECK_EQ s6, 420, 2
  TEST_PASS

  .balign 8
itcm_target:
  .word 0, 0
itcm_source:
  .word 0x5a5a0001, 0xa5a50002
