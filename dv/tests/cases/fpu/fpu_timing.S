// Use latencies, pairing and the frm rule of the float instructions. Each
// distance is recorded and the program branches on them once at the end, so
// QEMU follows it that far.
#include "../timing/timing.h"
#include "fpu.h"

// Record the issue distance since T_START against the expected one
.macro T_RECORD expected, slot
  csrr s1, mcycle
  sub s1, s1, s0
  sw s1, 4 * \slot(s4)
  addi s1, s1, -\expected
  snez s1, s1
  or s9, s9, s1
.endm

  TEST_BEGIN
  T_SETUP
  la s4, fpu_distances
  li s9, 0
  li a1, 0x3F800000
  li a2, 0x40400000
  li a3, 0x40000000

  // Use latency 2
  T_START
  fadd.s a0, a1, a2
  addi a4, a0, 1
  T_RECORD 5, 0

  T_START
  fmul.s a0, a1, a2
  fmul.s a4, a0, a0
  T_RECORD 5, 1

  T_START
  fadd.s a0, a1, a2
  fadd.s a4, a0, a1
  fadd.s a5, a4, a1
  T_RECORD 8, 2

  T_START
  fmadd.s a0, a1, a2, a3
  fnmsub.s a4, a1, a2, a0
  T_RECORD 5, 3

  T_START
  fle.s a0, a1, a2
  beq a0, zero, fpu_timing_fail
  addi a4, a5, 1
  T_RECORD 5, 4

  T_START
  fcvt.w.s a0, a2
  sw a0, 0(s2)
  T_RECORD 5, 5

  // The gap filled by float ops, which never pair with each other
  T_START
  fadd.s a0, a1, a2
  fmul.s a4, a1, a2
  fsub.s a5, a1, a2
  fadd.s a6, a0, a1
  T_RECORD 5, 6

  T_START
  fsgnj.s a0, a1, a2
  fmin.s a4, a1, a2
  fclass.s a5, a1
  feq.s a6, a1, a2
  T_RECORD 5, 7

  // Producers of other kinds feeding a float op
  T_START
  lw a4, 0(s2)
  fadd.s a0, a4, a1
  T_RECORD 4, 8

  T_START
  mul a4, a1, a2
  fadd.s a0, a4, a1
  T_RECORD 5, 9

  T_START
  addi a4, a1, 0
  fadd.s a0, a4, a1
  T_RECORD 3, 10

  T_START
  csrr a4, mscratch
  fadd.s a0, a4, a1
  T_RECORD 5, 11

  // A float op pairs with an ALU op, a load, a store, a multiply and a
  // branch, in either slot
  T_START
  fadd.s a0, a1, a2
  addi a4, a5, 1
  fmul.s a6, a1, a2
  addi a7, a5, 2
  T_RECORD 3, 12

  T_START
  addi a4, a5, 1
  fadd.s a0, a1, a2
  addi a7, a5, 2
  fmul.s a6, a1, a2
  T_RECORD 3, 13

  T_START
  fadd.s a0, a1, a2
  lw a4, 4(s2)
  lw a5, 8(s2)
  fmul.s a6, a1, a2
  T_RECORD 3, 14

  // The second store waits a cycle by the store rule and takes the fmul.s
  // along
  T_START
  fadd.s a0, a1, a2
  sw a4, 12(s2)
  sw a5, 16(s2)
  fmul.s a6, a1, a2
  T_RECORD 4, 15

  T_START
  fdiv.s a0, a1, a2
  T_RECORD 20, 16

  T_START
  fadd.s a0, a1, a2
  mul a4, a5, a6
  mulh a7, a5, a6
  fmul.s a6, a1, a2
  T_RECORD 3, 17

  T_START
  fadd.s a0, a1, a2
  bne zero, zero, fpu_timing_fail
  bne zero, zero, fpu_timing_fail
  fmul.s a6, a1, a2
  T_RECORD 3, 18

  // Paired with a jal the float op costs nothing: the target issues three
  // cycles after the pair
  T_START
  fadd.s a0, a1, a2
  jal zero, 2f
  TARGET_AT 0
2:
  addi a4, a5, 1
  T_RECORD 5, 19

  // A divide as slot B ends the group, and a divide in slot A lets nothing
  // pair with it
  T_START
  fadd.s a0, a1, a2
  div a4, a5, a6
  T_RECORD 20, 20

  T_START
  div a4, a5, a6
  fadd.s a0, a1, a2
  T_RECORD 21, 21

  // fdiv.s and fsqrt.s: 18 cycles, nothing issues behind them meanwhile
  T_START
  fdiv.s a0, a1, a2
  fadd.s a4, a0, a1
  T_RECORD 21, 22

  T_START
  fsqrt.s a0, a2
  addi a4, a5, 1
  T_RECORD 21, 23

  T_START
  addi a4, a5, 1
  fdiv.s a0, a1, a2
  T_RECORD 20, 24

  T_START
  fdiv.s a0, a1, a2
  fsqrt.s a4, a0
  T_RECORD 39, 25

  T_START
  fsqrt.s a0, a2
  div a4, a0, a2
  T_RECORD 39, 26

  T_START
  mul a4, a5, a6
  fsqrt.s a0, a2
  T_RECORD 20, 27

  // An FMA pairs with an instruction that uses both of its own read ports,
  // in either slot
  T_START
  fmadd.s a0, a1, a2, a3
  add a4, a5, a6
  fmsub.s a7, a1, a2, a3
  sw a5, 20(s2)
  T_RECORD 3, 28

  T_START
  add a4, a5, a6
  fnmadd.s a0, a1, a2, a3
  sw a5, 24(s2)
  fnmsub.s a7, a1, a2, a3
  T_RECORD 3, 29

  // Slot B never reads or writes the float op's rd, x0 excepted
  T_START
  fadd.s a0, a1, a2
  addi a0, a5, 1
  T_RECORD 3, 30

  T_START
  fadd.s zero, a1, a2
  addi a4, zero, 1
  T_RECORD 2, 31

  // Dynamic rm behind a write of frm or fcsr waits until the write has
  // left WB. A read or a write of fflags adds no wait.
  T_START
  csrw frm, zero
  fadd.s a0, a1, a2, dyn
  T_RECORD 6, 32

  T_START
  csrwi fcsr, 0
  fcvt.s.w a0, a1, dyn
  T_RECORD 6, 33

  T_START
  csrrsi a4, frm, 2
  fmadd.s a0, a1, a2, a3, dyn
  T_RECORD 6, 34

  T_START
  csrw frm, zero
  fadd.s a0, a1, a2, rne
  T_RECORD 3, 35

  T_START
  csrw frm, zero
  fsgnjn.s a0, a1, a2
  T_RECORD 3, 36

  T_START
  csrs frm, zero
  fadd.s a0, a1, a2, dyn
  T_RECORD 3, 37

  T_START
  csrrci a4, fcsr, 0
  fdiv.s a0, a1, a2, dyn
  T_RECORD 21, 38

  T_START
  csrwi fflags, 0
  fadd.s a0, a1, a2, dyn
  T_RECORD 3, 39

  T_START
  csrw frm, zero
  addi a4, a5, 1
  fadd.s a0, a1, a2, dyn
  T_RECORD 6, 40

  // A flags read right behind the float op sees its flags without waiting
  T_START
  fdiv.s a0, a1, a2
  csrr a4, fflags
  T_RECORD 21, 41
  T_START
  fadd.s a0, a1, a2
  csrr a5, fflags
  T_RECORD 3, 42
  T_START
  fmul.s a0, a1, a2
  csrrw a6, fcsr, zero
  T_RECORD 3, 43

  CHECK_EQ a4, FFLAGS_NX, 50
  CHECK_EQ a5, FFLAGS_NX, 51
  CHECK_EQ a6, FFLAGS_NX, 52
  bnez s9, fpu_timing_fail
  TEST_PASS
fpu_timing_fail:
  TEST_FAIL 2

  T_BUFFERS
  .section .bss
  .balign 4
fpu_distances:
  .space 4 * 64
