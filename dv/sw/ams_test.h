// Test program helpers: end of test, checks and trap hooks
#ifndef AMS_TEST_H
#define AMS_TEST_H

#define AMS_TOHOST 0x80107FF8
#define AMS_PASS 1

#define AMS_MSTATUS_MIE 0x8
#define AMS_MSTATUS_MPIE 0x80
#define AMS_MSTATUS_MPP 0x1800
#define AMS_MSTATUS_MPRV 0x20000

// Trap log written by ams_trap_record
#define AMS_LOG_COUNT 0
#define AMS_LOG_CAUSE 4
#define AMS_LOG_TVAL 8
#define AMS_LOG_EPC 12
#define AMS_LOG_RESUME 16
#define AMS_LOG_BYTES 24

#ifdef __ASSEMBLER__

// Test body entry, called from crt0
.macro TEST_BEGIN
  .text
  .globl main
  .align 2
main:
.endm

// Store a code to tohost and stop
.macro TEST_END code
  li t6, \code
  la t5, tohost
  sw t6, 0(t5)
99:
  j 99b
.endm

.macro TEST_PASS
  TEST_END AMS_PASS
.endm

.macro TEST_FAIL code
  TEST_END \code
.endm

// Fail with code unless reg equals value; t6 is clobbered
.macro CHECK_EQ reg, value, code
  li t6, \value
  beq \reg, t6, 98f
  TEST_FAIL \code
98:
.endm

// Fail with code unless two registers are equal
.macro CHECK_REG a, b, code
  beq \a, \b, 98f
  TEST_FAIL \code
98:
.endm

// Install a trap handler
.macro SET_TRAP label
  la t6, \label
  csrw mtvec, t6
.endm

// Expect the trap handler ams_trap_record to be in place
.macro TRAP_RECORD_ON
  SET_TRAP ams_trap_record
.endm

// Resume at label after the next trap (in M-mode)
.macro TRAP_RESUME_AT label
  la t5, ams_trap_log
  la t6, \label
  sw t6, AMS_LOG_RESUME(t5)
.endm

// Check the last trap count, cause and value; t4 to t6 are clobbered
.macro CHECK_TRAP count, cause, tval, code
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, \count, \code
  lw t5, AMS_LOG_CAUSE(t4)
  CHECK_EQ t5, \cause, \code
  lw t5, AMS_LOG_TVAL(t4)
  CHECK_EQ t5, \tval, \code
.endm

// Running count of expected traps; EXPECT_TRAP checks the latest one
.set ams_expected_traps, 0
.macro EXPECT_TRAP cause, tval, code
  .set ams_expected_traps, ams_expected_traps + 1
  CHECK_TRAP ams_expected_traps, \cause, \tval, \code
.endm

// Same, with mtval held in a register other than t4 to t6
.macro EXPECT_TRAP_REG cause, tval_reg, code
  .set ams_expected_traps, ams_expected_traps + 1
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, ams_expected_traps, \code
  lw t5, AMS_LOG_CAUSE(t4)
  CHECK_EQ t5, \cause, \code
  lw t5, AMS_LOG_TVAL(t4)
  CHECK_REG t5, \tval_reg, \code
.endm

// Same, with mtval and mepc given as labels
.macro EXPECT_TRAP_AT cause, tval_label, epc_label, code
  .set ams_expected_traps, ams_expected_traps + 1
  la t4, ams_trap_log
  lw t5, AMS_LOG_COUNT(t4)
  CHECK_EQ t5, ams_expected_traps, \code
  lw t5, AMS_LOG_CAUSE(t4)
  CHECK_EQ t5, \cause, \code
  lw t5, AMS_LOG_TVAL(t4)
  la t6, \tval_label
  CHECK_REG t5, t6, \code
  CHECK_TRAP_EPC \epc_label, \code
.endm

// Check the last trap mepc against a label
.macro CHECK_TRAP_EPC label, code
  la t4, ams_trap_log
  lw t5, AMS_LOG_EPC(t4)
  la t6, \label
  CHECK_REG t5, t6, \code
.endm

#else

#include <stdint.h>

static inline void ams_tohost(uint32_t code) {
  *(volatile uint32_t *)AMS_TOHOST = code;
  for (;;) {
  }
}

#define AMS_CSR_READ(csr)                                    \
  ({                                                         \
    uint32_t value_;                                         \
    __asm__ volatile("csrr %0, " #csr : "=r"(value_));       \
    value_;                                                  \
  })

#endif

#endif
