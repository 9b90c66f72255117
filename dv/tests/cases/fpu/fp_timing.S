// Float issue timing: use latencies, pairing, fdiv.s and fsqrt.s, and the
// dynamic-rm wait behind a CSR write of frm or fcsr
#include "../timing/timing.h"
.option arch, +zfinx

  TEST_BEGIN
  T_SETUP
  li a1, 0x3F800000
  li a2, 0x40000000
  li a3, 0x40400000
  li a5, 0x40800000

  // Pipelined results have use latency 2
  T_START
  fadd.s a0, a1, a2
  T_CHECK 2, 2

  T_START
  fadd.s a0, a1, a2
  fadd.s a4, a0, a2
  T_CHECK 5, 3

  T_START
  fmadd.s a0, a1, a2, a3
  addi a4, a0, 1
  T_CHECK 5, 4

  T_START
  fcvt.w.s a0, a1
  add a4, a0, a0
  T_CHECK 5, 5

  T_START
  fclass.s a0, a1
  feq.s a4, a1, a2
  fsgnjx.s a6, a0, a4
  T_CHECK 6, 6

  // One float instruction a pair, and it pairs with every other kind
  T_START
  fadd.s a0, a1, a2
  fmul.s a4, a1, a2
  T_CHECK 3, 7

  T_START
  fadd.s a0, a1, a2
  addi a4, a5, 1
  T_CHECK 2, 8

  T_START
  addi a4, a5, 1
  fsub.s a0, a1, a2
  T_CHECK 2, 9

  T_START
  fmin.s a0, a1, a2
  lw a4, 0(s2)
  mul a6, a1, a2
  fmax.s a7, a1, a2
  T_CHECK 3, 10

  // Slot B never reads slot A's rd, rs3 included
  T_START
  addi a6, a5, 1
  fmadd.s a0, a1, a2, a6
  T_CHECK 3, 11

  T_START
  addi a6, a5, 1
  fmadd.s a0, a1, a2, a3
  T_CHECK 2, 12

  // fdiv.s and fsqrt.s take 18 cycles and end their group
  T_START
  fdiv.s a0, a1, a2
  T_CHECK 20, 13

  T_START
  fsqrt.s a0, a2
  T_CHECK 20, 14

  T_START
  fdiv.s a0, a1, a2
  addi a4, a5, 1
  T_CHECK 21, 15

  T_START
  fdiv.s a0, a1, a2
  fadd.s a4, a0, a2
  T_CHECK 21, 16

  T_START
  addi a4, a5, 1
  fsqrt.s a0, a2
  T_CHECK 20, 17

  T_START
  fadd.s a4, a1, a2
  fdiv.s a0, a1, a2
  T_CHECK 21, 18

  T_START
  div a4, a5, a2
  fdiv.s a0, a1, a2
  T_CHECK 39, 19

  // A dynamic rm waits while a CSR write of frm or fcsr is in EX, MEM or WB
  T_START
  csrw frm, zero
  fadd.s a0, a1, a2
  T_CHECK 6, 20

  T_START
  csrw frm, zero
  fadd.s a0, a1, a2, rne
  T_CHECK 3, 21

  T_START
  csrwi fcsr, 0
  addi a4, a5, 1
  fmadd.s a0, a1, a2, a3
  T_CHECK 6, 22

  T_START
  csrw frm, zero
  fsgnj.s a0, a1, a2
  T_CHECK 3, 23

  T_START
  csrw fflags, zero
  fadd.s a0, a1, a2
  T_CHECK 3, 24

  T_START
  csrr a4, frm
  fadd.s a0, a1, a2
  T_CHECK 3, 25

  T_START
  csrsi frm, 0
  fadd.s a0, a1, a2
  T_CHECK 3, 26

  T_START
  csrw frm, zero
  addi a4, a5, 1
  addi a6, a5, 1
  addi a7, a5, 1
  fsqrt.s a0, a2
  T_CHECK 24, 27

  TEST_PASS

  T_BUFFERS
