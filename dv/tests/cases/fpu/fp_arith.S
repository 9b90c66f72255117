// Float results on the integer registers, flags, fcsr fields and the
// dynamic rounding mode
#include "ams_test.h"
.option arch, +zfinx

.macro CHECK_FLAGS value, code
  csrrw t3, fflags, zero
  CHECK_EQ t3, \value, \code
.endm

TEST_BEGIN
  // Reset values
  csrr a0, fcsr
  CHECK_EQ a0, 0, 2

  // Plain results, no flags
  li a1, 0x3F800000
  li a2, 0x40000000
  fadd.s a0, a1, a2
  CHECK_EQ a0, 0x40400000, 3
  fmadd.s a0, a1, a2, a2
  CHECK_EQ a0, 0x40800000, 4
  fnmadd.s a0, a1, a2, a2
  CHECK_EQ a0, 0xC0800000, 5
  fmsub.s a0, a2, a2, a1
  CHECK_EQ a0, 0x40400000, 6
  fnmsub.s a0, a2, a2, a1
  CHECK_EQ a0, 0xC0400000, 7
  CHECK_FLAGS 0, 8

  // x0 reads as +0.0, and a write to x0 is dropped but its flags stay
  fadd.s a0, x0, x0
  CHECK_EQ a0, 0, 10
  li a3, 0x3F800001
  li a4, 0x33800000
  fadd.s x0, a3, a4
  CHECK_EQ x0, 0, 11
  CHECK_FLAGS 0x01, 12

  // Sign injection keeps the NaN payload and raises nothing
  li a1, 0x7FC01234
  fneg.s a0, a1
  CHECK_EQ a0, 0xFFC01234, 13
  li a1, 0x7F800001
  fsgnjx.s a0, a1, a0
  CHECK_EQ a0, 0xFF800001, 14
  CHECK_FLAGS 0, 15

  // Canonical NaN and invalid operations
  li a1, 0x7FC01234
  li a2, 0x3F800000
  fadd.s a0, a1, a2
  CHECK_EQ a0, 0x7FC00000, 16
  CHECK_FLAGS 0, 17
  li a1, 0x7F800000
  fmul.s a0, a1, x0
  CHECK_EQ a0, 0x7FC00000, 18
  CHECK_FLAGS 0x10, 19
  li a2, 0xBF800000
  fsqrt.s a0, a2
  CHECK_EQ a0, 0x7FC00000, 20
  CHECK_FLAGS 0x10, 21
  li a3, 0x7FC00000
  fmadd.s a0, x0, a1, a3
  CHECK_EQ a0, 0x7FC00000, 22
  CHECK_FLAGS 0x10, 23

  // Division by zero, overflow and underflow
  li a1, 0xBF800000
  fdiv.s a0, a1, x0
  CHECK_EQ a0, 0xFF800000, 24
  CHECK_FLAGS 0x08, 25
  li a1, 0x7F7FFFFF
  fadd.s a0, a1, a1, rtz
  CHECK_EQ a0, 0x7F7FFFFF, 26
  CHECK_FLAGS 0x05, 27
  li a1, 0x00800001
  li a2, 0x3F000000
  fmul.s a0, a1, a2, rne
  CHECK_EQ a0, 0x00400000, 28
  CHECK_FLAGS 0x03, 29
  li a1, 0x3F7FFFFE
  li a2, 0x00800001
  fmul.s a0, a1, a2, rne
  CHECK_EQ a0, 0x00800000, 30
  CHECK_FLAGS 0x01, 31

  // Conversions saturate with NV only
  li a1, 0x7FC00000
  fcvt.w.s a0, a1
  CHECK_EQ a0, 0x7FFFFFFF, 32
  fcvt.wu.s a0, a1
  CHECK_EQ a0, 0xFFFFFFFF, 33
  CHECK_FLAGS 0x10, 34
  li a1, 0xBF800000
  fcvt.wu.s a0, a1
  CHECK_EQ a0, 0, 35
  CHECK_FLAGS 0x10, 36
  li a1, 0xBE99999A
  fcvt.wu.s a0, a1, rtz
  CHECK_EQ a0, 0, 37
  CHECK_FLAGS 0x01, 38
  li a1, -7
  fcvt.s.w a0, a1
  CHECK_EQ a0, 0xC0E00000, 39
  fcvt.s.wu a0, a1, rtz
  CHECK_EQ a0, 0x4F7FFFFF, 40
  CHECK_FLAGS 0x01, 41

  // Compares and fclass
  li a1, 0x80000000
  feq.s a0, a1, x0
  CHECK_EQ a0, 1, 42
  flt.s a0, a1, x0
  CHECK_EQ a0, 0, 43
  fle.s a0, a1, x0
  CHECK_EQ a0, 1, 44
  CHECK_FLAGS 0, 45
  li a2, 0x7FC00000
  feq.s a0, a2, x0
  CHECK_EQ a0, 0, 46
  CHECK_FLAGS 0, 47
  fle.s a0, a2, x0
  CHECK_EQ a0, 0, 48
  CHECK_FLAGS 0x10, 49
  fclass.s a0, a1
  CHECK_EQ a0, 0x008, 50
  fclass.s a0, a2
  CHECK_EQ a0, 0x200, 51
  li a2, 0x7F800001
  fmin.s a0, a2, a1
  CHECK_EQ a0, 0x80000000, 52
  CHECK_FLAGS 0x10, 53
  fmax.s a0, a1, x0
  CHECK_EQ a0, 0, 54
  fmin.s a0, x0, a1
  CHECK_EQ a0, 0x80000000, 55
  CHECK_FLAGS 0, 56

  // Flags accrue over several instructions, on top of a written value
  li a1, 0x3F800001
  li a2, 0x33800000
  csrwi fflags, 0x04
  fadd.s a0, a1, a2
  fdiv.s a0, a1, x0
  csrr a0, fflags
  CHECK_EQ a0, 0x0D, 57
  csrr a0, fcsr
  CHECK_EQ a0, 0x0D, 58

  // Field masks
  li a1, 0xFFFFFFFF
  csrw fcsr, a1
  csrr a0, fcsr
  CHECK_EQ a0, 0xFF, 59
  csrr a0, frm
  CHECK_EQ a0, 7, 60
  csrr a0, fflags
  CHECK_EQ a0, 0x1F, 61
  csrw frm, a1
  csrw fflags, a1
  csrr a0, fcsr
  CHECK_EQ a0, 0xFF, 62
  csrw fcsr, zero

  // Dynamic rounding of 2.5 to an integer in every mode
  li a1, 0x40200000
  csrwi frm, 0
  fcvt.w.s a0, a1
  CHECK_EQ a0, 2, 63
  csrwi frm, 1
  fcvt.w.s a0, a1
  CHECK_EQ a0, 2, 64
  csrwi frm, 2
  fcvt.w.s a0, a1
  CHECK_EQ a0, 2, 65
  csrwi frm, 3
  fcvt.w.s a0, a1
  CHECK_EQ a0, 3, 66
  csrwi frm, 4
  fcvt.w.s a0, a1
  CHECK_EQ a0, 3, 67
  li a1, 0xC0200000
  fcvt.w.s a0, a1
  CHECK_EQ a0, -3, 68
  li t0, 0x40
  csrw fcsr, t0
  fcvt.w.s a0, a1
  CHECK_EQ a0, -3, 69
  csrr a0, fcsr
  CHECK_EQ a0, 0x41, 70

  // A static rm needs no valid frm
  csrwi frm, 7
  li a1, 0x40200000
  fcvt.w.s a0, a1, rup
  CHECK_EQ a0, 3, 71
  csrw fcsr, zero

  // mstatus.FS and SD read zero, misa has no F
  li a1, 0x80006000
  csrs mstatus, a1
  csrr a0, mstatus
  and a0, a0, a1
  CHECK_EQ a0, 0, 72
  csrr a0, misa
  CHECK_EQ a0, 0x40101104, 73

  TEST_PASS
