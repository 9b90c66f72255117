# Breakpoint comparators: the exception action, the debug action with the
# step over the matched instruction, the lowest comparator deciding, slot B,
# a match at a 32-bit instruction's upper half and a match ahead of an
# instruction access fault
# tb-args: +dbg=wait,r:dpc,r:dcsr,r:mbpctrl,r:mbpaddr1,w:mbpctrl:0,w:dcsr:7,resume,wait,r:dpc,r:x9,w:mbpctrl:8a,w:dcsr:3,resume
#include "ams_test.h"

#define MBPADDR0 0x7E0
#define MBPADDR1 0x7E1
#define MBPADDR2 0x7E2
#define MBPADDR3 0x7E3
#define MBPCTRL 0x7E4

TEST_BEGIN
  # 32-bit forms only, so that the upper-half case has an upper half
  .option norvc
  TRAP_RECORD_ON
  li s1, 0

  # exception action, seen by the very next instruction
  la t0, match_first
  csrw MBPADDR0, t0
  li t0, 0x01
  csrw MBPCTRL, t0
match_first:
  addi s1, s1, 1
  EXPECT_TRAP_AT 3, match_first, match_first, 2
  CHECK_EQ s1, 0, 3

  # a 32-bit instruction matches at its own address only
  la t0, match_upper
  addi t0, t0, 2
  csrw MBPADDR0, t0
match_upper:
  addi s1, s1, 1
  CHECK_EQ s1, 1, 4

  # the matched instruction would have been slot B
  la t0, match_slot_b
  csrw MBPADDR0, t0
  addi a0, zero, 5
match_slot_b:
  addi s1, s1, 1
  EXPECT_TRAP_AT 3, match_slot_b, match_slot_b, 5
  CHECK_EQ s1, 1, 6
  CHECK_EQ a0, 5, 7

  # comparator 0 with the exception beats comparator 2 with debug mode
  la t0, match_lowest
  csrw MBPADDR2, t0
  csrw MBPADDR0, t0
  li t0, 0x45
  csrw MBPCTRL, t0
match_lowest:
  addi s1, s1, 1
  EXPECT_TRAP_AT 3, match_lowest, match_lowest, 8
  CHECK_EQ s1, 1, 9

  # comparator 1 with debug mode beats comparator 3 with the exception;
  # the debug module steps over the instruction with the comparators off
  # and enables them again
  la t0, match_debug
  csrw MBPADDR1, t0
  csrw MBPADDR3, t0
  li t0, 0x2A
  csrw MBPCTRL, t0
match_debug:
  addi s1, s1, 1
  csrr a1, MBPCTRL
  csrw MBPCTRL, zero
  CHECK_EQ s1, 2, 10
  CHECK_EQ a1, 0x8A, 11

  # a match ahead of the instruction access fault outside ITCM
  li t0, 0x1000
  csrw MBPADDR0, t0
  li t1, 0x01
  csrw MBPCTRL, t1
  TRAP_RESUME_AT after_outside
  jalr t0
after_outside:
  EXPECT_TRAP_AT 3, 0x1000, 0x1000, 12
  csrw MBPCTRL, zero
  li t0, 0x1000
  TRAP_RESUME_AT after_fault
  jalr t0
after_fault:
  EXPECT_TRAP_AT 1, 0x1000, 0x1000, 13
  TEST_PASS
