// Resumes requested while slave writes into ITCM land on the halted hart. A
// resume in the write slot of a beat, full or partial, or in the cycle before
// it, is held back in the refetch cycle after the slot and taken a cycle
// later. A resume in the read slot of a partial beat is taken in the next
// cycle. The first four halts fall in strict mode, the next four in slot mode.
// The schedule assumes slot phase 0, which puts every slot in a cycle that is
// 15 modulo 16.
// tb-args: +slot_phase=0 +dbg=halt:100,r:dpc,at:111,resume,halt:+30,r:dpc,at:175,resume,halt:+30,r:dpc,at:223,resume,halt:+40,r:dpc,at:270,resume,halt:+430,r:dpc,at:719,resume,halt:+30,r:dpc,at:783,resume,halt:+30,r:dpc,at:831,resume,halt:+50,r:dpc,at:894,resume +dma_itcm_write=104:@spare0:@fresh:1,146:@spare1:@fresh:1:0f,208:@spare2:@fresh:1:0f,266:@spare3:@fresh:1,704:@spare4:@fresh:1,752:@spare5:@fresh:1:f0,816:@spare6:@fresh:1:f0,884:@spare7:@fresh:1
// tb-seeds: 1 2
#include "ams_test.h"

.option norvc

#define CSR_MTCMARB 0x7C8
#define FRESH_LOW 0x5a5a0001
#define FRESH_HIGH 0x5a5a0002

// Fail with code unless the word at spare + offset holds value
.macro CHECK_WORD offset, value, code
  lw t2, \offset(s3)
  CHECK_EQ t2, \value, \code
.endm

  TEST_BEGIN
  // strict mode
  li s1, 0
  li t0, 150
1:
  addi s1, s1, 1
  addi t1, t1, 3
  addi t0, t0, -1
  bnez t0, 1b

  // slot mode
  li t0, 1
  csrw CSR_MTCMARB, t0
  li s2, 0
  li t0, 150
2:
  addi s2, s2, 1
  addi t1, t1, 3
  addi t0, t0, -1
  bnez t0, 2b
  csrw CSR_MTCMARB, zero
  CHECK_EQ s1, 150, 2
  CHECK_EQ s2, 150, 3

  // full beats write both words, partial ones only their strobes
  la s3, spare0
  CHECK_WORD 0, FRESH_LOW, 4
  CHECK_WORD 4, FRESH_HIGH, 5
  CHECK_WORD 8, FRESH_LOW, 6
  CHECK_WORD 12, 0, 7
  CHECK_WORD 16, FRESH_LOW, 8
  CHECK_WORD 20, 0, 9
  CHECK_WORD 24, FRESH_LOW, 10
  CHECK_WORD 28, FRESH_HIGH, 11
  CHECK_WORD 32, FRESH_LOW, 12
  CHECK_WORD 36, FRESH_HIGH, 13
  CHECK_WORD 40, 0, 14
  CHECK_WORD 44, FRESH_HIGH, 15
  CHECK_WORD 48, 0, 16
  CHECK_WORD 52, FRESH_HIGH, 17
  CHECK_WORD 56, FRESH_LOW, 18
  CHECK_WORD 60, FRESH_HIGH, 19
  TEST_PASS

  .balign 8
fresh:
  .word FRESH_LOW, FRESH_HIGH
spare0:
  .word 0, 0
spare1:
  .word 0, 0
spare2:
  .word 0, 0
spare3:
  .word 0, 0
spare4:
  .word 0, 0
spare5:
  .word 0, 0
spare6:
  .word 0, 0
spare7:
  .word 0, 0
