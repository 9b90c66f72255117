// fflags, frm and fcsr: reset values, field widths, the set and clear forms,
// flags accrued onto a written value and read right after the float op that
// raised them, mstatus.FS and SD read as zero, and all three CSRs and the
// float instructions in U-mode
#include "fpu.h"

.macro ENTER_USER label
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  la t0, \label
  csrw mepc, t0
  mret
.endm

  TEST_BEGIN
  // Reset values
  csrr a0, fflags
  csrr a1, frm
  csrr a2, fcsr
  CHECK_EQ a0, 0, 2
  CHECK_EQ a1, 0, 3
  CHECK_EQ a2, 0, 4

  TRAP_RECORD_ON
  li t0, 0xFFFFFFFF
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0

  // Field widths: the upper bits read 0 and ignore writes
  li t0, -1
  csrrw a0, fflags, t0
  csrr a1, fflags
  csrr a2, fcsr
  CHECK_EQ a0, 0, 10
  CHECK_EQ a1, 0x1F, 11
  CHECK_EQ a2, 0x1F, 12
  csrrw a0, frm, t0
  csrr a1, frm
  csrr a2, fcsr
  CHECK_EQ a0, 0, 13
  CHECK_EQ a1, 7, 14
  CHECK_EQ a2, 0xFF, 15
  csrrw a0, fcsr, zero
  CHECK_EQ a0, 0xFF, 16
  li t0, 0x5A5A5A6B
  csrrw a0, fcsr, t0
  csrr a1, fflags
  csrr a2, frm
  csrr a3, fcsr
  CHECK_EQ a1, 0x0B, 17
  CHECK_EQ a2, 3, 18
  CHECK_EQ a3, 0x6B, 19

  // Set and clear forms, with and without a write
  csrrsi a0, fflags, 0x14
  csrrci a1, fflags, 0x01
  csrrs a2, fflags, zero
  CHECK_EQ a0, 0x0B, 20
  CHECK_EQ a1, 0x1F, 21
  CHECK_EQ a2, 0x1E, 22
  csrrci a0, frm, 1
  csrrsi a1, frm, 4
  csrrc a2, frm, zero
  CHECK_EQ a0, 3, 23
  CHECK_EQ a1, 2, 24
  CHECK_EQ a2, 6, 25
  li t0, 0xE0
  csrrc a0, fcsr, t0
  csrrwi a1, fcsr, 0x1F
  csrrwi a2, frm, 4
  csrr a3, fcsr
  CHECK_EQ a0, 0xDE, 26
  CHECK_EQ a1, 0x1E, 27
  CHECK_EQ a2, 0, 28
  CHECK_EQ a3, 0x9F, 29
  csrwi fcsr, 0

  // Flags accrue onto a written value, and a read right after the float op
  // sees them
  li a1, 0x3F800000
  li a2, 0x40400000
  csrwi fflags, FFLAGS_DZ
  fdiv.s a0, a1, a2
  csrr a3, fflags
  CHECK_EQ a3, FFLAGS_DZ | FFLAGS_NX, 30
  csrwi fflags, FFLAGS_UF
  fadd.s a0, a1, a2
  csrr a3, fflags
  CHECK_EQ a3, FFLAGS_UF, 31
  fmul.s a0, a1, a2
  fsqrt.s a4, a2
  csrrw a3, fcsr, zero
  CHECK_EQ a3, FFLAGS_UF | FFLAGS_NX, 32
  li a5, 0x7FA00000
  feq.s a0, a5, a1
  csrrc a3, fflags, zero
  CHECK_EQ a3, FFLAGS_NV, 33

  // A write to fflags between two float ops clears what the first raised
  fdiv.s a0, a1, zero
  csrwi fflags, 0
  fadd.s a0, a1, a1
  csrr a3, fflags
  CHECK_EQ a3, 0, 34

  // mstatus.FS and SD stay zero, and float work never traps on them
  li t0, 0x80006000
  csrs mstatus, t0
  csrr a0, mstatus
  li t0, 0x80006000
  and a0, a0, t0
  CHECK_EQ a0, 0, 40
  li t0, 0x80006000
  csrc mstatus, t0
  fadd.s a0, a1, a2
  CHECK_EQ a0, 0x40800000, 41
  csrwi fcsr, 0

  // U-mode: the three CSRs, float work with a dynamic rm and an illegal
  // float encoding, which the handler steps over back into U-mode
  li a3, 0x40800000
  ENTER_USER user_code
user_back:
  .set ams_expected_traps, ams_expected_traps + 1
  EXPECT_TRAP 8, 0, 50
  CHECK_EQ s2, 0x1F, 51
  CHECK_EQ s3, 0x3F, 52
  CHECK_EQ s4, 0x3EAAAAAA, 53
  CHECK_EQ s5, FFLAGS_NX, 54
  CHECK_EQ s6, 0x40000000, 55
  CHECK_EQ s7, 0x41, 56
  csrr a0, fcsr
  CHECK_EQ a0, 0x41, 57
  csrwi fcsr, 0
  TEST_PASS

user_code:
  li t0, 0x3F
  csrw fflags, t0
  csrr s2, fflags
  csrwi fflags, 0
  csrwi frm, 1
  csrr s3, frm
  csrsi fcsr, 0x1F
  csrr s3, fcsr
  csrwi fflags, 0
  fdiv.s s4, a1, a2, dyn
  csrrw s5, fflags, zero
  .word 0x00C5D553  // fadd.s a0, a1, a2 with rm 5
  fsqrt.s s6, a3, rup
  li t0, 0x41
  csrw fcsr, t0
  csrr s7, fcsr
  TRAP_RESUME_AT user_back
  ecall
