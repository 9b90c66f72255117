// Illegal float encodings under Zfinx report their bits in mtval, and the
// float CSRs are open to U-mode
#include "ams_test.h"
.option arch, +zfinx

.macro ENTER_USER label
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  la t0, \label
  csrw mepc, t0
  mret
.endm

TEST_BEGIN
  TRAP_RECORD_ON

  // Every width of LOAD-FP and STORE-FP
  .word 0x0005A507
  EXPECT_TRAP 2, 0x0005A507, 10
  .word 0x0005B507
  EXPECT_TRAP 2, 0x0005B507, 11
  .word 0x00059507
  EXPECT_TRAP 2, 0x00059507, 12
  .word 0x00A5A027
  EXPECT_TRAP 2, 0x00A5A027, 13
  .word 0x00A5B027
  EXPECT_TRAP 2, 0x00A5B027, 14
  .word 0x00A5C027
  EXPECT_TRAP 2, 0x00A5C027, 15

  // fmv.x.w and fmv.w.x, which Zfinx removes
  .word 0xE0058553
  EXPECT_TRAP 2, 0xE0058553, 16
  .word 0xF0058553
  EXPECT_TRAP 2, 0xF0058553, 17

  // Double, half and quad formats
  .word 0x02C5F553
  EXPECT_TRAP 2, 0x02C5F553, 18
  .word 0x04C58553
  EXPECT_TRAP 2, 0x04C58553, 19
  .word 0x06C58553
  EXPECT_TRAP 2, 0x06C58553, 20
  .word 0x5A058553
  EXPECT_TRAP 2, 0x5A058553, 21
  .word 0x22C58553
  EXPECT_TRAP 2, 0x22C58553, 22
  .word 0xE2059553
  EXPECT_TRAP 2, 0xE2059553, 23
  .word 0x6AC5F543
  EXPECT_TRAP 2, 0x6AC5F543, 24
  .word 0x6CC58547
  EXPECT_TRAP 2, 0x6CC58547, 25
  .word 0x6EC5854B
  EXPECT_TRAP 2, 0x6EC5854B, 26
  .word 0x6AC5854F
  EXPECT_TRAP 2, 0x6AC5854F, 27

  // rm 101 and 110
  .word 0x00C5D553
  EXPECT_TRAP 2, 0x00C5D553, 28
  .word 0x08C5E553
  EXPECT_TRAP 2, 0x08C5E553, 29
  .word 0x10C5D553
  EXPECT_TRAP 2, 0x10C5D553, 30
  .word 0x18C5E553
  EXPECT_TRAP 2, 0x18C5E553, 31
  .word 0x5805D553
  EXPECT_TRAP 2, 0x5805D553, 32
  .word 0xC005E553
  EXPECT_TRAP 2, 0xC005E553, 33
  .word 0xC015D553
  EXPECT_TRAP 2, 0xC015D553, 34
  .word 0xD005E553
  EXPECT_TRAP 2, 0xD005E553, 35
  .word 0xD015D553
  EXPECT_TRAP 2, 0xD015D553, 36
  .word 0x68C5D543
  EXPECT_TRAP 2, 0x68C5D543, 37
  .word 0x68C5E547
  EXPECT_TRAP 2, 0x68C5E547, 38
  .word 0x68C5D54B
  EXPECT_TRAP 2, 0x68C5D54B, 39
  .word 0x68C5E54F
  EXPECT_TRAP 2, 0x68C5E54F, 40

  // Unused funct3 values
  .word 0x20C5B553
  EXPECT_TRAP 2, 0x20C5B553, 41
  .word 0x20C5F553
  EXPECT_TRAP 2, 0x20C5F553, 42
  .word 0x28C5A553
  EXPECT_TRAP 2, 0x28C5A553, 43
  .word 0x28C5F553
  EXPECT_TRAP 2, 0x28C5F553, 44
  .word 0xA0C5B553
  EXPECT_TRAP 2, 0xA0C5B553, 45
  .word 0xA0C5F553
  EXPECT_TRAP 2, 0xA0C5F553, 46
  .word 0xE005A553
  EXPECT_TRAP 2, 0xE005A553, 47
  .word 0xE005F553
  EXPECT_TRAP 2, 0xE005F553, 48
  .word 0xE0159553
  EXPECT_TRAP 2, 0xE0159553, 49
  .word 0xE0158553
  EXPECT_TRAP 2, 0xE0158553, 50

  // rs2 of fsqrt.s and the conversions, and unlisted funct7 values
  .word 0x58158553
  EXPECT_TRAP 2, 0x58158553, 51
  .word 0x59F5F553
  EXPECT_TRAP 2, 0x59F5F553, 52
  .word 0xC0258553
  EXPECT_TRAP 2, 0xC0258553, 53
  .word 0xD0358553
  EXPECT_TRAP 2, 0xD0358553, 54
  .word 0x30C58553
  EXPECT_TRAP 2, 0x30C58553, 55
  .word 0x38C58553
  EXPECT_TRAP 2, 0x38C58553, 56
  .word 0x40158553
  EXPECT_TRAP 2, 0x40158553, 57
  .word 0x48C58553
  EXPECT_TRAP 2, 0x48C58553, 58
  .word 0xB0C58553
  EXPECT_TRAP 2, 0xB0C58553, 59
  .word 0xF0158553
  EXPECT_TRAP 2, 0xF0158553, 60
  .word 0xF8C58553
  EXPECT_TRAP 2, 0xF8C58553, 61
  .word 0x60058553
  EXPECT_TRAP 2, 0x60058553, 62

  // Compressed float loads and stores, zero-extended in mtval
  .hword 0x6188
  EXPECT_TRAP 2, 0x6188, 70
  .hword 0xE188
  EXPECT_TRAP 2, 0xE188, 71
  .hword 0x2188
  EXPECT_TRAP 2, 0x2188, 72
  .hword 0xA188
  EXPECT_TRAP 2, 0xA188, 73
  .hword 0x6502
  EXPECT_TRAP 2, 0x6502, 74
  .hword 0xE02A
  EXPECT_TRAP 2, 0xE02A, 75
  .hword 0x2502
  EXPECT_TRAP 2, 0x2502, 76
  .hword 0xA02A
  EXPECT_TRAP 2, 0xA02A, 77

  // A dynamic rm is illegal while frm holds 5, 6 or 7, decided with the
  // value the CSR write right before it left
  li a1, 0x3F800000
  li a2, 0x40000000
  csrwi frm, 5
  fadd.s a0, a1, a2
  EXPECT_TRAP 2, 0x00C5F553, 80
  csrwi frm, 6
  fcvt.s.w a0, a1
  EXPECT_TRAP 2, 0xD005F553, 81
  li t0, 0xE0
  csrw fcsr, t0
  fmadd.s a0, a1, a2, a1
  EXPECT_TRAP 2, 0x58C5F543, 82
  fsqrt.s a0, a2
  EXPECT_TRAP 2, 0x58067553, 83

  // Without an rm field, and with a static one, frm does not matter
  li a0, 0
  fsgnjn.s a0, a1, a2
  CHECK_EQ a0, 0xBF800000, 84
  fadd.s a0, a1, a2, rdn
  CHECK_EQ a0, 0x40400000, 85
  csrwi frm, 4
  fadd.s a0, a1, a2
  CHECK_EQ a0, 0x40400000, 86
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, ams_expected_traps, 87

  // U-mode reads and writes every float CSR
  li t0, 0xFFFFFFFF
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0
  csrw fcsr, zero
  TRAP_RESUME_AT user_back
  ENTER_USER user_code
user_back:
  EXPECT_TRAP 8, 0, 90
  CHECK_EQ s4, 0x03, 91
  CHECK_EQ s5, 0x41, 92
  csrr a0, fcsr
  CHECK_EQ a0, 0x41, 93
  TEST_PASS

user_code:
  csrwi frm, 3
  csrr s4, frm
  csrwi fflags, 1
  li t0, 0x41
  csrrw s5, fcsr, t0
  csrr s5, fcsr
  ecall
