# Multiply and divide with sign corners, division by zero and overflow
#include "ams_test.h"

.macro MD op, a, b, expect, code
  li a0, \a
  li a1, \b
  \op a2, a0, a1
  CHECK_EQ a2, \expect, \code
.endm

TEST_BEGIN
  MD mul, 6, 7, 42, 2
  MD mul, -3, 5, -15, 3
  MD mul, 0x80000000, -1, 0x80000000, 4
  MD mul, 0x12345678, 0x9ABCDEF0, 0x242D2080, 5
  MD mulh, -1, -1, 0, 6
  MD mulh, 0x80000000, 0x80000000, 0x40000000, 7
  MD mulh, 0x7FFFFFFF, -1, 0xFFFFFFFF, 8
  MD mulhu, -1, -1, 0xFFFFFFFE, 9
  MD mulhu, 0x80000000, 2, 1, 10
  MD mulhsu, -1, -1, 0xFFFFFFFF, 11
  MD mulhsu, 0x80000000, 0xFFFFFFFF, 0x80000000, 12
  MD mulhsu, 2, 0x80000000, 1, 13

  MD div, 20, 6, 3, 20
  MD div, -20, 6, -3, 21
  MD div, 20, -6, -3, 22
  MD div, -20, -6, 3, 23
  MD div, 0x80000000, -1, 0x80000000, 24
  MD div, 5, 0, 0xFFFFFFFF, 25
  MD divu, 20, 6, 3, 26
  MD divu, -1, 2, 0x7FFFFFFF, 27
  MD divu, 5, 0, 0xFFFFFFFF, 28
  MD rem, 20, 6, 2, 30
  MD rem, -20, 6, -2, 31
  MD rem, 20, -6, 2, 32
  MD rem, 0x80000000, -1, 0, 33
  MD rem, 5, 0, 5, 34
  MD remu, 20, 6, 2, 35
  MD remu, -1, 10, 5, 36
  MD remu, 5, 0, 5, 37

  # results used right away and chained through the divider
  li a0, 100
  li a1, 7
  mul a2, a0, a1
  div a3, a2, a1
  rem a4, a2, a0
  add a5, a3, a4
  CHECK_EQ a5, 100, 40

  # divide as the younger of a pair, and a divide writing x0
  li a0, 9
  li a1, 3
  addi a6, a0, 1
  divu a7, a0, a1
  div x0, a0, a1
  CHECK_EQ a6, 10, 41
  CHECK_EQ a7, 3, 42
  TEST_PASS
