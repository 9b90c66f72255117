# Integer register-register and register-immediate operations with corner operands
#include "ams_test.h"

TEST_BEGIN
  # lui and auipc
  lui a0, 0xFFFFF
  CHECK_EQ a0, 0xFFFFF000, 2
  lui a0, 0x80000
  CHECK_EQ a0, 0x80000000, 3
auipc_here:
  auipc a1, 0
  la a2, auipc_here
  CHECK_REG a1, a2, 4
auipc_far:
  auipc a1, 0x1
  la a2, auipc_far
  sub a1, a1, a2
  CHECK_EQ a1, 0x1000, 5

  # add, sub and overflow wrap
  li a0, 0x7FFFFFFF
  li a1, 1
  add a2, a0, a1
  CHECK_EQ a2, 0x80000000, 10
  sub a3, a2, a1
  CHECK_EQ a3, 0x7FFFFFFF, 11
  sub a3, zero, a1
  CHECK_EQ a3, 0xFFFFFFFF, 12
  addi a4, a0, -2048
  CHECK_EQ a4, 0x7FFFF7FF, 13
  addi a4, a0, 2047
  CHECK_EQ a4, 0x800007FE, 14

  # compares, signed and unsigned
  li a0, -1
  li a1, 1
  slt a2, a0, a1
  CHECK_EQ a2, 1, 20
  sltu a2, a0, a1
  CHECK_EQ a2, 0, 21
  slti a2, a0, 0
  CHECK_EQ a2, 1, 22
  sltiu a2, a1, -1
  CHECK_EQ a2, 1, 23
  sltiu a2, zero, 1
  CHECK_EQ a2, 1, 24
  slt a2, a1, a1
  CHECK_EQ a2, 0, 25
  li a3, 0x80000000
  slt a2, a3, a1
  CHECK_EQ a2, 1, 26
  sltu a2, a3, a1
  CHECK_EQ a2, 0, 27
  sltu a2, a3, a3
  CHECK_EQ a2, 0, 28
  sltu a2, a1, a3
  CHECK_EQ a2, 1, 29
  sltiu a2, a1, 1
  CHECK_EQ a2, 0, 15
  slti a2, a1, 1
  CHECK_EQ a2, 0, 16

  # logic
  li a0, 0xF0F0A5A5
  li a1, 0x0FF05A5A
  xor a2, a0, a1
  CHECK_EQ a2, 0xFF00FFFF, 30
  or a2, a0, a1
  CHECK_EQ a2, 0xFFF0FFFF, 31
  and a2, a0, a1
  CHECK_EQ a2, 0x00F00000, 32
  xori a2, a0, -1
  CHECK_EQ a2, 0x0F0F5A5A, 33
  ori a2, a0, 0x7FF
  CHECK_EQ a2, 0xF0F0A7FF, 34
  andi a2, a0, -16
  CHECK_EQ a2, 0xF0F0A5A0, 35

  # shifts by 0, 1, 31 and by a register whose upper bits are set
  li a0, 0x80000001
  slli a2, a0, 0
  CHECK_EQ a2, 0x80000001, 40
  slli a2, a0, 31
  CHECK_EQ a2, 0x80000000, 41
  srli a2, a0, 31
  CHECK_EQ a2, 1, 42
  srai a2, a0, 31
  CHECK_EQ a2, 0xFFFFFFFF, 43
  srai a2, a0, 1
  CHECK_EQ a2, 0xC0000000, 44
  li a1, 0xFFFFFFE1
  sll a2, a0, a1
  CHECK_EQ a2, 0x00000002, 45
  srl a2, a0, a1
  CHECK_EQ a2, 0x40000000, 46
  sra a2, a0, a1
  CHECK_EQ a2, 0xC0000000, 47

  # writes to x0 are dropped
  addi x0, x0, 5
  add a2, x0, x0
  CHECK_EQ a2, 0, 50
  lui x0, 0x12345
  CHECK_EQ x0, 0, 51

  # back-to-back dependent chain
  li a0, 1
  add a0, a0, a0
  add a0, a0, a0
  add a0, a0, a0
  add a0, a0, a0
  CHECK_EQ a0, 16, 60
  TEST_PASS
