// Float work in slot mode under DMA traffic, with slave writes into ITCM: a
// slot freezes a float op where it stands, so its WB stays the third moving
// cycle after issue, and a write drops the ops in EX, MEM and WB, which leave
// no flag and issue again, and abandons a running fdiv.s or fsqrt.s. Every
// slot phase is run, so slots fall in every stage of every op of the loop.
// tb-args: +dma_traffic +dma_delay=1 +slot_phase=random +dma_itcm_write=700:@fpu_patch:@fpu_patch:1,931:@fpu_patch:@fpu_patch:1,1163:@fpu_patch:@fpu_patch:1,1402:@fpu_patch:@fpu_patch:1,1637:@fpu_patch:@fpu_patch:1,1871:@fpu_patch:@fpu_patch:1,2110:@fpu_patch:@fpu_patch:1,2344:@fpu_patch:@fpu_patch:1
// tb-seeds: 1 2 3 4
#include "../dma/dma_program.h"
#include "fpu.h"

#define ROUNDS 48

  TEST_BEGIN
  SLOT_MODE_ON
  la s2, dma_dtcm_buffer
  li s4, ROUNDS
  li s5, 0
  li s6, 0
  li a1, 0x3F800000
  li a2, 0x3FC00000
  li s7, 0x3E800000
  li s8, 0x3F800000

  // Each round feeds the last round's results back, so that a dropped or
  // doubled op would change every value after it. a2 becomes 1 - a1 / 4,
  // which keeps the values in range.
  .balign 8
fpu_patch:
1:
  csrwi fflags, 0
  fadd.s a0, a1, a2
  fmul.s a3, a0, a2
  lw t0, 0(s2)
  fmadd.s a4, a3, a1, a0
  sw a4, 4(s2)
  fdiv.s a5, a4, a2
  fsqrt.s a6, a5
  fcvt.w.s t1, a6, rtz
  add s5, s5, t1
  fmin.s a1, a6, a2
  fsgnjx.s a7, a4, a0
  fnmsub.s a2, a1, s7, s8, rdn
  csrr t2, fflags
  add s6, s6, t2
  fclass.s t3, a2
  add s6, s6, t3
  feq.s t4, a1, a6
  add s5, s5, t4
  addi s4, s4, -1
  bnez s4, 1b

  SLOT_MODE_OFF
  csrr a0, fcsr
  TEST_PASS

  DMA_BUFFERS
