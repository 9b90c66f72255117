// Encodings that Zfinx leaves illegal trap with cause 2 and the instruction
// bits in mtval, write no register and raise no flag. The trap handler steps
// over each one. Encodings the assembler refuses are given as words.
#include "fpu.h"

// The code counts up with every expected trap
.set illegal_code, 2
.macro ILLEGAL_WORD bits
  .word \bits
  EXPECT_TRAP 2, \bits, illegal_code
  .set illegal_code, illegal_code + 1
.endm

.macro ILLEGAL_HALF bits
  .half \bits
  EXPECT_TRAP 2, \bits, illegal_code
  .set illegal_code, illegal_code + 1
.endm

  TEST_BEGIN
  TRAP_RECORD_ON
  la a1, fpu_data
  li a2, 0x3F800000
  li a3, 0x40000000
  li a0, 0x5A5A5A5A

  // LOAD-FP and STORE-FP at every width
  ILLEGAL_WORD 0x0005A507  // flw a0, 0(a1)
  ILLEGAL_WORD 0x0085B507  // fld a0, 8(a1)
  ILLEGAL_WORD 0x00259507  // flh a0, 2(a1)
  ILLEGAL_WORD 0x0105C507  // flq a0, 16(a1)
  ILLEGAL_WORD 0x00058507  // LOAD-FP width 000
  ILLEGAL_WORD 0x0005E507  // LOAD-FP width 110
  ILLEGAL_WORD 0x0005F507  // LOAD-FP width 111
  ILLEGAL_WORD 0x00A5A227  // fsw a0, 4(a1)
  ILLEGAL_WORD 0x00A5B427  // fsd a0, 8(a1)
  ILLEGAL_WORD 0x00A59127  // fsh a0, 2(a1)
  ILLEGAL_WORD 0x00A58027  // STORE-FP width 000
  ILLEGAL_WORD 0x00A5D027  // STORE-FP width 101
  // Illegal comes before misaligned
  ILLEGAL_WORD 0x0035A507  // flw a0, 3(a1)

  // Moves that Zfinx removes
  ILLEGAL_WORD 0xE0058553  // fmv.x.w a0, a1
  ILLEGAL_WORD 0xF0058553  // fmv.w.x a0, a1

  // Compressed float loads and stores
  ILLEGAL_HALF 0x6088  // c.flw a0, 0(s1)
  ILLEGAL_HALF 0xE088  // c.fsw a0, 0(s1)
  ILLEGAL_HALF 0x6502  // c.flwsp a0, 0(sp)
  ILLEGAL_HALF 0xE02A  // c.fswsp a0, 0(sp)
  ILLEGAL_HALF 0x2088  // c.fld a0, 0(s1)
  ILLEGAL_HALF 0xA088  // c.fsd a0, 0(s1)
  ILLEGAL_HALF 0x2502  // c.fldsp a0, 0(sp)
  ILLEGAL_HALF 0xA02A  // c.fsdsp a0, 0(sp)
  ILLEGAL_HALF 0x7FFC  // c.flw s7, 124(a5)
  ILLEGAL_HALF 0xFFFE  // c.fswsp t6, 252(sp)

  // Formats other than single
  ILLEGAL_WORD 0x02C58553  // fadd.d a0, a1, a2, rne
  ILLEGAL_WORD 0x04C58553  // fadd.h a0, a1, a2, rne
  ILLEGAL_WORD 0x06C58553  // fadd.q a0, a1, a2, rne
  ILLEGAL_WORD 0x5A05F553  // fsqrt.d a0, a1, dyn
  ILLEGAL_WORD 0x24C58553  // fsgnj.h a0, a1, a2
  ILLEGAL_WORD 0xA2C5A553  // feq.d a0, a1, a2
  ILLEGAL_WORD 0xE6059553  // fclass.q a0, a1
  ILLEGAL_WORD 0xC2059553  // fcvt.w.d a0, a1, rtz
  ILLEGAL_WORD 0x6AC58543  // fmadd.d a0, a1, a2, a3, rne
  ILLEGAL_WORD 0x6EC58543  // fmadd.q a0, a1, a2, a3, rne
  ILLEGAL_WORD 0x6CC58547  // fmsub.h a0, a1, a2, a3, rne
  ILLEGAL_WORD 0x6EC5854B  // fnmsub.q a0, a1, a2, a3, rne
  ILLEGAL_WORD 0x6AC5854F  // fnmadd.d a0, a1, a2, a3, rne

  // Static rm 101 and 110 in every instruction with an rm field
  ILLEGAL_WORD 0x00C5D553  // fadd.s rm 5
  ILLEGAL_WORD 0x00C5E553  // fadd.s rm 6
  ILLEGAL_WORD 0x08C5D553  // fsub.s rm 5
  ILLEGAL_WORD 0x08C5E553  // fsub.s rm 6
  ILLEGAL_WORD 0x10C5D553  // fmul.s rm 5
  ILLEGAL_WORD 0x10C5E553  // fmul.s rm 6
  ILLEGAL_WORD 0x18C5D553  // fdiv.s rm 5
  ILLEGAL_WORD 0x18C5E553  // fdiv.s rm 6
  ILLEGAL_WORD 0x5805D553  // fsqrt.s rm 5
  ILLEGAL_WORD 0x5805E553  // fsqrt.s rm 6
  ILLEGAL_WORD 0xC005D553  // fcvt.w.s rm 5
  ILLEGAL_WORD 0xC005E553  // fcvt.w.s rm 6
  ILLEGAL_WORD 0xC015D553  // fcvt.wu.s rm 5
  ILLEGAL_WORD 0xC015E553  // fcvt.wu.s rm 6
  ILLEGAL_WORD 0xD005D553  // fcvt.s.w rm 5
  ILLEGAL_WORD 0xD005E553  // fcvt.s.w rm 6
  ILLEGAL_WORD 0xD015D553  // fcvt.s.wu rm 5
  ILLEGAL_WORD 0xD015E553  // fcvt.s.wu rm 6
  ILLEGAL_WORD 0x68C5D543  // fmadd.s rm 5
  ILLEGAL_WORD 0x68C5E543  // fmadd.s rm 6
  ILLEGAL_WORD 0x68C5D547  // fmsub.s rm 5
  ILLEGAL_WORD 0x68C5E547  // fmsub.s rm 6
  ILLEGAL_WORD 0x68C5D54B  // fnmsub.s rm 5
  ILLEGAL_WORD 0x68C5E54B  // fnmsub.s rm 6
  ILLEGAL_WORD 0x68C5D54F  // fnmadd.s rm 5
  ILLEGAL_WORD 0x68C5E54F  // fnmadd.s rm 6

  // Unused funct3, rs2 and funct7 values, and Zfa
  ILLEGAL_WORD 0x20C5B553  // fsgnj funct3 011
  ILLEGAL_WORD 0x20C5C553  // fsgnj funct3 100
  ILLEGAL_WORD 0x20C5D553  // fsgnj funct3 101
  ILLEGAL_WORD 0x20C5E553  // fsgnj funct3 110
  ILLEGAL_WORD 0x20C5F553  // fsgnj funct3 111
  ILLEGAL_WORD 0x28C5A553  // fmin/fmax funct3 010
  ILLEGAL_WORD 0x28C5B553  // fmin/fmax funct3 011
  ILLEGAL_WORD 0x28C5F553  // fmin/fmax funct3 111
  ILLEGAL_WORD 0xA0C5B553  // compare funct3 011
  ILLEGAL_WORD 0xA0C5C553  // compare funct3 100
  ILLEGAL_WORD 0xA0C5F553  // compare funct3 111
  ILLEGAL_WORD 0xE0159553  // fclass.s with rs2 1
  ILLEGAL_WORD 0xE005A553  // fclass funct3 010
  ILLEGAL_WORD 0xE005F553  // fclass funct3 111
  ILLEGAL_WORD 0x58158553  // fsqrt.s with rs2 1
  ILLEGAL_WORD 0x58C58553  // fsqrt.s with rs2 12
  ILLEGAL_WORD 0xC0259553  // fcvt.l.s a0, a1
  ILLEGAL_WORD 0xC0359553  // fcvt.lu.s a0, a1
  ILLEGAL_WORD 0xD0258553  // fcvt.s.l a0, a1
  ILLEGAL_WORD 0xC0859553  // fcvt.w.s with rs2 8
  ILLEGAL_WORD 0xF0100553  // fli.s a0, 1
  ILLEGAL_WORD 0x40458553  // fround.s a0, a1
  ILLEGAL_WORD 0x40158553  // fcvt.s.d a0, a1
  ILLEGAL_WORD 0xFEC58553  // funct7 1111111
  ILLEGAL_WORD 0x30C58553  // funct7 0011000
  ILLEGAL_WORD 0x90C58553  // funct7 1001000
  ILLEGAL_WORD 0xE8058553  // funct7 1110100
  CHECK_EQ a0, 0x5A5A5A5A, 200

  // Dynamic rm with frm 5, 6 and 7, each written right before its use
  li a1, 0x3F800000
  fsrmi 5
  ILLEGAL_WORD 0x00C5F553  // fadd.s a0, a1, a2, dyn
  fsrmi 6
  ILLEGAL_WORD 0x5805F553  // fsqrt.s a0, a1, dyn
  fsrmi 7
  ILLEGAL_WORD 0x68C5F543  // fmadd.s a0, a1, a2, a3, dyn
  ILLEGAL_WORD 0xC005F553  // fcvt.w.s a0, a1, dyn
  ILLEGAL_WORD 0xD015F553  // fcvt.s.wu a0, a1, dyn
  ILLEGAL_WORD 0x18C5F553  // fdiv.s a0, a1, a2, dyn
  ILLEGAL_WORD 0x68C5F54B  // fnmsub.s a0, a1, a2, a3, dyn
  li t0, 0xA0
  csrw fcsr, t0
  ILLEGAL_WORD 0x08C5F553  // fsub.s a0, a1, a2, dyn
  li t0, 6
  csrw frm, t0
  ILLEGAL_WORD 0xC015F553  // fcvt.wu.s a0, a1, dyn
  CHECK_EQ a0, 0x5A5A5A5A, 201

  // With frm illegal, a static rm and the instructions without rm still work
  fadd.s a0, a1, a2, rne
  CHECK_EQ a0, 0x40000000, 202
  fsgnjn.s a0, a1, a2
  CHECK_EQ a0, 0xBF800000, 203
  fmin.s a0, a1, a3
  CHECK_EQ a0, 0x3F800000, 204
  fcvt.w.s a0, a3, rup
  CHECK_EQ a0, 2, 205

  // A legal frm written right before a dynamic-rm instruction is the one
  // it sees, in both directions
  fsrmi 3
  fdiv.s a0, a1, a3, dyn
  CHECK_EQ a0, 0x3F000000, 206
  fsrmi 7
  ILLEGAL_WORD 0x10C5F553  // fmul.s a0, a1, a2, dyn
  fsrmi 1
  fmul.s a0, a1, a3, dyn
  CHECK_EQ a0, 0x40000000, 207
  csrwi fcsr, 0
  fadd.s a0, a1, a3, dyn
  CHECK_EQ a0, 0x40400000, 208

  // No trap left a flag
  csrr a4, fcsr
  CHECK_EQ a4, 0, 209
  TEST_PASS

  .section .data
  .balign 8
fpu_data:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x55555555
