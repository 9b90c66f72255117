// A float handler on the frame: the thread divides with frm RDN and NX
// already set, the handler sets frm RUP, divides and raises NV with 0/0,
// and after the stacked mret the thread's divides round down again with
// its own fcsr. The instructions are Zfinx, written with .insn so that the
// program keeps the plain build flags.
// tb-args: +irq=700:1:1,701:1:0
#include "stack.h"

#define ONE 0x3F800000
#define THREE 0x40400000
#define THIRD_DOWN 0x3EAAAAAA
#define THIRD_UP 0x3EAAAAAB
#define FRM_RDN 2
#define FRM_RUP 3
#define FLAG_NV 0x10
#define FLAG_NX 0x01
#define FCSR_T ((FRM_RDN << 5) | FLAG_NX)
#define FCSR_H ((FRM_RUP << 5) | FLAG_NV | FLAG_NX)

// fdiv.s rd, rs1, rs2 with the dynamic rounding mode
.macro FDIV_DYN rd, rs1, rs2
  .insn r 0x53, 7, 0x0C, \rd, \rs1, \rs2
.endm

  TEST_BEGIN
  IRQ_INIT vectors
  csrsi MIRQTRIG0, 2
  li t0, 0x50
  csrw MIRQPRIO0, t0
  csrsi MIRQEN0, 2
  csrwi MSTACK, MSTACK_EN
  MSTATUS_KNOWN
  li t0, FCSR_T
  csrw CSR_FCSR, t0
  mv s1, sp
  li a1, ONE
  li a2, THREE
  li s5, THIRD_DOWN
  csrsi mstatus, AMS_MSTATUS_MIE
1:
  FDIV_DYN a0, a1, a2
  bne a0, s5, 2f
  lw s3, 0(s2)
  beqz s3, 1b

  FDIV_DYN a0, a1, a2
  bne a0, s5, 2f
  csrr s3, CSR_FCSR
  SCHECK s3, FCSR_T, 3
  SCHECK a1, ONE, 4
  SCHECK a2, THREE, 4
  CHECK_REG sp, s1, 5
  TEST_PASS
2:
  TEST_FAIL 6

  .balign 8
handler:
  CHECK_WORD sp, FR_FCSR, FCSR_T, 10
  csrwi CSR_FCSR, 0
  csrwi 0x002, FRM_RUP
  li a1, ONE
  li a2, THREE
  FDIV_DYN a0, a1, a2
  SCHECK a0, THIRD_UP, 11
  li a1, 0
  FDIV_DYN a0, a1, a1
  csrr t0, CSR_FCSR
  SCHECK t0, FCSR_H, 12
  csrr t0, 0x001
  SCHECK t0, FLAG_NV | FLAG_NX, 13
  li t0, 1
  sw t0, 0(s2)
  mret

  IRQ_UNEXPECTED

  .balign 4
vectors:
  .word irq_unexpected, handler

  IRQ_LOG 2
