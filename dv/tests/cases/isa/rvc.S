# Every compressed form with its immediate corners
#include "ams_test.h"

TEST_BEGIN
  .option push
  .option rvc
  mv s11, sp
  la sp, rvc_frame

  # stack-pointer based forms
  c.addi4spn a0, sp, 4
  la a1, rvc_frame + 4
  CHECK_REG a0, a1, 2
  c.addi4spn a0, sp, 1020
  la a1, rvc_frame + 1020
  CHECK_REG a0, a1, 3
  li a2, 0x13579BDF
  c.swsp a2, 252(sp)
  c.lwsp a3, 252(sp)
  CHECK_EQ a3, 0x13579BDF, 4
  c.swsp a2, 0(sp)
  c.lwsp a4, 0(sp)
  CHECK_REG a4, a2, 5
  c.addi16sp sp, 496
  c.addi16sp sp, -512
  la a1, rvc_frame - 16
  CHECK_REG sp, a1, 6
  c.addi16sp sp, 16

  # register based loads and stores, offsets 0 and 124
  la s0, rvc_frame
  li s1, 0x2468ACE0
  c.sw s1, 124(s0)
  c.lw a5, 124(s0)
  CHECK_REG a5, s1, 7
  c.sw s1, 0(s0)
  c.lw a5, 0(s0)
  CHECK_REG a5, s1, 8

  # constants
  c.li a0, -32
  CHECK_EQ a0, 0xFFFFFFE0, 10
  c.li a0, 31
  CHECK_EQ a0, 31, 11
  c.lui a0, 0xFFFE0
  CHECK_EQ a0, 0xFFFE0000, 12
  c.lui a0, 0x1F
  CHECK_EQ a0, 0x0001F000, 13
  c.addi a0, -32
  CHECK_EQ a0, 0x0001EFE0, 14
  c.addi a0, 31
  CHECK_EQ a0, 0x0001EFFF, 15
  c.nop

  # shifts and logic on the compressed register set
  li s0, 0x80000001
  c.slli s0, 31
  CHECK_EQ s0, 0x80000000, 20
  c.srai s0, 31
  CHECK_EQ s0, 0xFFFFFFFF, 21
  c.srli s0, 1
  CHECK_EQ s0, 0x7FFFFFFF, 22
  c.andi s0, -32
  CHECK_EQ s0, 0x7FFFFFE0, 23
  c.andi s0, 5
  CHECK_EQ s0, 0, 24
  li s0, 0xF0F0F0F0
  li s1, 0x0FF00FF0
  mv a0, s0
  c.sub a0, s1
  CHECK_EQ a0, 0xE100E100, 25
  mv a0, s0
  c.xor a0, s1
  CHECK_EQ a0, 0xFF00FF00, 26
  mv a0, s0
  c.or a0, s1
  CHECK_EQ a0, 0xFFF0FFF0, 27
  mv a0, s0
  c.and a0, s1
  CHECK_EQ a0, 0x00F000F0, 28
  c.mv a1, s1
  CHECK_EQ a1, 0x0FF00FF0, 29
  c.add a1, s0
  CHECK_EQ a1, 0x00E100E0, 30
  c.slli t3, 1
  c.li t3, 0
  c.add t3, t3
  CHECK_EQ t3, 0, 31

  # compressed control transfers
  li s0, 0
  c.beqz s0, 1f
  TEST_FAIL 40
1:
  c.bnez s0, rvc_bad
  li s0, 3
2:
  addi s0, s0, -1
  c.bnez s0, 2b
  c.beqz s0, 3f
  TEST_FAIL 41
3:
  c.jal rvc_sub
rvc_link:
  la a1, rvc_link
  CHECK_REG s2, a1, 42
  la a0, rvc_sub
  c.jalr a0
rvc_link2:
  la a1, rvc_link2
  CHECK_REG ra, a1, 43
  la a0, rvc_tail
  c.jr a0
  TEST_FAIL 44
rvc_after_tail:
  c.j 4f
  TEST_FAIL 45
4:
  mv sp, s11
  TEST_PASS

rvc_bad:
  TEST_FAIL 46

rvc_sub:
  mv s2, ra
  c.jr ra
rvc_tail:
  c.j rvc_after_tail
  .option pop

  .data
  .align 3
  .space 16
rvc_frame:
  .space 1024
