# CSR access rules, WARL fields, read-only and missing CSRs, U-mode counter access
# Source 5's line is high from cycle 10 on, for the wfi at the end.
# tb-args: +irq=10:5:1
#include "ams_test.h"

# csrrs a0, csr, x0 must trap as illegal
.macro READ_ILLEGAL csr, code
  csrr a0, \csr
  EXPECT_TRAP 2, (\csr << 20) | 0x2573, \code
.endm

# csrrw x0, csr, a1 must trap as illegal
.macro WRITE_ILLEGAL csr, code
  csrw \csr, a1
  EXPECT_TRAP 2, (\csr << 20) | 0x59073, \code
.endm

# Write a value and check what reads back
.macro WRITE_READ csr, value, expect, code
  li a1, \value
  csrw \csr, a1
  csrr a0, \csr
  CHECK_EQ a0, \expect, \code
.endm

.macro READ_IS csr, expect, code
  csrr a0, \csr
  CHECK_EQ a0, \expect, \code
.endm

.macro ENTER_USER label
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  la t0, \label
  csrw mepc, t0
  mret
.endm

TEST_BEGIN
  TRAP_RECORD_ON
  li a1, -1

  # identification and fixed values
  READ_IS misa, 0x40101104, 2
  csrw misa, zero
  READ_IS misa, 0x40101104, 3
  READ_IS mvendorid, 0, 4
  READ_IS marchid, 0, 5
  READ_IS mimpid, 1, 6
  READ_IS mhartid, 0, 7
  READ_IS 0xF15, 0, 8
  READ_IS mstatush, 0, 9
  WRITE_READ mstatush, -1, 0, 10
  READ_IS 0x323, 1, 11
  READ_IS 0x324, 2, 12
  READ_IS 0x325, 3, 13
  READ_IS 0x326, 4, 14
  WRITE_READ 0x323, 7, 1, 15
  READ_IS 0x327, 0, 16
  READ_IS 0x33F, 0, 17

  # read-only CSRs: set and clear with x0 read, any write traps
  csrrs a0, mimpid, zero
  CHECK_EQ a0, 1, 20
  csrrci a0, mimpid, 0
  CHECK_EQ a0, 1, 21
  WRITE_ILLEGAL 0xF11, 22
  WRITE_ILLEGAL 0xF14, 23
  WRITE_ILLEGAL 0xC00, 24
  WRITE_ILLEGAL 0xFC0, 25
  csrrsi a0, mimpid, 1
  EXPECT_TRAP 2, (0xF13 << 20) | (1 << 15) | 0x6573, 26

  # CSRs that do not exist, and the debug CSRs outside debug mode
  READ_ILLEGAL 0x7E5, 32
  READ_ILLEGAL 0x7E8, 33
  READ_ILLEGAL 0x7A0, 37
  READ_ILLEGAL 0x7B0, 38
  READ_ILLEGAL 0x7B1, 39
  READ_ILLEGAL 0x7B2, 40
  READ_ILLEGAL 0xC01, 41
  READ_ILLEGAL 0xC81, 42
  READ_ILLEGAL 0xB01, 43
  READ_ILLEGAL 0x321, 44
  READ_ILLEGAL 0x105, 45
  READ_ILLEGAL 0x180, 46
  READ_ILLEGAL 0x000, 47
  READ_ILLEGAL 0x3C0, 48

  # WARL and masked fields
  WRITE_READ mstatus, -1, 0x00021888, 50
  WRITE_READ mstatus, 0x00000800, 0x1800, 51
  WRITE_READ mstatus, 0x00001000, 0x1800, 52
  WRITE_READ mstatus, 0, 0, 53
  WRITE_READ mstatus, 0x00000800, 0, 54
  WRITE_READ mstatus, 0x00001800, 0x1800, 67
  WRITE_READ mie, -1, 0x800, 55
  WRITE_READ mie, 0, 0, 56
  WRITE_READ mip, -1, 0, 57
  WRITE_READ mscratch, 0xA5A5F00F, 0xA5A5F00F, 58
  WRITE_READ mepc, -1, 0xFFFFFFFE, 59
  WRITE_READ mcause, -1, 0x8000001F, 60
  WRITE_READ mtval, 0x12345678, 0x12345678, 61
  WRITE_READ mcounteren, -1, 0x7D, 62
  WRITE_READ mcounteren, 0, 0, 63
  WRITE_READ mcountinhibit, 0x2, 0, 64
  WRITE_READ 0x7C8, 2, 0, 65
  csrw 0x7D1, a1
  csrw 0x7D0, zero
  csrr a0, 0x7D0
  csrr a0, 0xFC0
  csrr a0, mtvec
  mv s0, a0
  li a1, 0x80000123
  csrw mtvec, a1
  csrr a0, mtvec
  csrw mtvec, s0
  CHECK_EQ a0, 0x80000120, 66

  # PMP registers: W without R, bits 6:5, lock, address width
  WRITE_READ pmpcfg0, 0x00000002, 0, 70
  WRITE_READ pmpcfg1, 0x00000062, 0, 71
  WRITE_READ pmpcfg1, 0x1F0F0B0D, 0x1F0F0B0D, 72
  WRITE_READ pmpaddr0, -1, 0x3FFFFFFF, 73
  WRITE_READ pmpaddr14, 0x100, 0x100, 74
  li a1, 0x8F000000
  csrw pmpcfg3, a1
  WRITE_READ pmpcfg3, 0x00010203, 0x8F010003, 75
  WRITE_READ pmpaddr15, 0x55, 0, 76
  WRITE_READ pmpaddr14, 0x200, 0x100, 77
  WRITE_READ pmpaddr13, 0x300, 0x300, 78
  WRITE_READ pmpcfg3, 0, 0x8F000000, 79

  # unused counters read 0 and ignore writes
  READ_IS hpmcounter7, 0, 80
  READ_IS 0xC9F, 0, 81
  WRITE_READ 0xB07, 9, 0, 82
  WRITE_READ 0xB9F, 9, 0, 83

  # open the whole map to U-mode in PMP entry 0 (NAPOT)
  li t0, 0x1F
  csrw pmpcfg0, t0

  # U-mode with mcounteren clear: counters, machine CSRs and wfi are illegal
  csrw mcounteren, zero
  ENTER_USER user_code_1
user_done_1:
  .set ams_expected_traps, ams_expected_traps + 6
  EXPECT_TRAP 8, 0, 90
  CHECK_EQ s1, 6, 91

  # with the enables set the user counters read, hpmcounter7 and time stay illegal
  li t0, 0x7D
  csrw mcounteren, t0
  .set user_session_2_traps, ams_expected_traps
  ENTER_USER user_code_2
user_done_2:
  .set ams_expected_traps, ams_expected_traps + 2
  EXPECT_TRAP 8, 0, 92
  CHECK_EQ s1, 10, 93
  csrw mcounteren, zero

  # interrupt controller registers, last because an ISA simulator has none
  READ_IS 0xBC0, 0, 100
  WRITE_READ 0xBC1, -1, -1, 101
  WRITE_READ 0xBC1, 0, 0, 102
  WRITE_READ 0xBC4, -1, -1, 103
  WRITE_READ 0xBC4, 0, 0, 104
  WRITE_READ 0xBC6, -1, 0xF, 105
  WRITE_READ 0xBC6, 0, 0, 106
  WRITE_READ 0xBC7, 0x1234, 0x34, 107
  WRITE_READ 0xBC7, 0, 0, 108
  WRITE_READ 0xBC8, -1, 0xFFFFFFFC, 109
  WRITE_READ 0xBC8, 0, 0, 110
  WRITE_READ 0xBC9, -1, 0, 111
  WRITE_READ 0xBD7, 0x87654321, 0x87654321, 112
  WRITE_READ 0xBD7, 0, 0, 113
  READ_IS 0xBC3, 0, 114
  READ_IS 0xBC2, 0x20, 115
  READ_ILLEGAL 0xBCA, 116
  READ_ILLEGAL 0xBCF, 117
  WRITE_ILLEGAL 0xBD8, 118
  READ_ILLEGAL 0xBDF, 119

  # breakpoint comparators, after the controller because an ISA simulator
  # has neither; no enabled address is ever fetched
  WRITE_READ 0x7E0, -1, 0xFFFFFFFE, 120
  WRITE_READ 0x7E1, 0x80000001, 0x80000000, 121
  WRITE_READ 0x7E2, 0x12345677, 0x12345676, 122
  WRITE_READ 0x7E3, 0x00000002, 0x00000002, 123
  WRITE_READ 0x7E4, 0xFFFFFF00, 0, 124
  WRITE_READ 0x7E4, 0x000000A0, 0xA0, 125
  li a1, 0x5A
  csrs 0x7E4, a1
  READ_IS 0x7E4, 0xFA, 126
  csrc 0x7E4, 0xF
  READ_IS 0x7E4, 0xF0, 127
  READ_IS 0x7E0, 0xFFFFFFFE, 128
  csrw 0x7E4, zero
  csrw 0x7E0, zero
  csrw 0x7E1, zero
  csrw 0x7E2, zero
  csrw 0x7E3, zero
  READ_IS 0x7E1, 0, 129

  # wfi retires in M-mode once an enabled source is pending, here source 5
  # at priority 0, which never requests
  li t0, 0x20
  csrs 0xBC0, t0
  wfi
  csrw 0xBC0, zero
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, ams_expected_traps, 84
  TEST_PASS

user_code_1:
  li s1, 0
  csrr a0, cycle
  addi s1, s1, 1
  csrr a0, instret
  addi s1, s1, 1
  csrr a0, hpmcounter3
  addi s1, s1, 1
  csrr a0, mstatus
  addi s1, s1, 1
  wfi
  addi s1, s1, 1
  csrr a0, 0xFC0
  addi s1, s1, 1
  TRAP_RESUME_AT user_done_1
  ecall

user_code_2:
  csrr a0, cycle
  csrr a0, cycleh
  csrr a0, instret
  csrr a0, instreth
  csrr a0, hpmcounter3
  csrr a0, hpmcounter4
  csrr a0, hpmcounter5h
  csrr a0, hpmcounter6
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  li t6, user_session_2_traps
  bne t5, t6, user_fail
  addi s1, s1, 2
  csrr a0, hpmcounter7
  addi s1, s1, 1
  csrr a0, time
  addi s1, s1, 1
  TRAP_RESUME_AT user_done_2
  ecall
user_fail:
  TEST_FAIL 94
