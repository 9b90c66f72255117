// Body of the periph_lat programs: loads and stores of every size and sign
// to peripheral memory, then their cost for a response latency of LATENCY
#include "periph.h"

  TEST_BEGIN
  TRAP_RECORD_ON
  P_SETUP

  // The memory starts at zero
  lw a0, 0(s1)
  CHECK_EQ a0, 0, 2

  // Word, then every byte and halfword with and without sign extension
  li a1, 0x89ABCDEF
  sw a1, 0(s1)
  lw a0, 0(s1)
  CHECK_EQ a0, 0x89ABCDEF, 3
  lb a0, 0(s1)
  CHECK_EQ a0, 0xFFFFFFEF, 4
  lbu a0, 0(s1)
  CHECK_EQ a0, 0xEF, 5
  lb a0, 1(s1)
  CHECK_EQ a0, 0xFFFFFFCD, 6
  lbu a0, 1(s1)
  CHECK_EQ a0, 0xCD, 7
  lb a0, 2(s1)
  CHECK_EQ a0, 0xFFFFFFAB, 8
  lbu a0, 2(s1)
  CHECK_EQ a0, 0xAB, 9
  lb a0, 3(s1)
  CHECK_EQ a0, 0xFFFFFF89, 10
  lbu a0, 3(s1)
  CHECK_EQ a0, 0x89, 11
  lh a0, 0(s1)
  CHECK_EQ a0, 0xFFFFCDEF, 12
  lhu a0, 0(s1)
  CHECK_EQ a0, 0xCDEF, 13
  lh a0, 2(s1)
  CHECK_EQ a0, 0xFFFF89AB, 14
  lhu a0, 2(s1)
  CHECK_EQ a0, 0x89AB, 15

  // Positive values stay as they are
  li a1, 0x12345678
  sw a1, 4(s1)
  lb a0, 4(s1)
  CHECK_EQ a0, 0x78, 16
  lb a0, 7(s1)
  CHECK_EQ a0, 0x12, 17
  lh a0, 4(s1)
  CHECK_EQ a0, 0x5678, 18
  lh a0, 6(s1)
  CHECK_EQ a0, 0x1234, 19

  // Byte stores in every lane take only the low byte of the register
  li a1, 0xA5A5A511
  sb a1, 8(s1)
  li a1, 0xA5A5A522
  sb a1, 9(s1)
  li a1, 0xA5A5A533
  sb a1, 10(s1)
  li a1, 0xA5A5A544
  sb a1, 11(s1)
  lw a0, 8(s1)
  CHECK_EQ a0, 0x44332211, 20

  // Halfword stores in both halves, and a byte into a written word
  li a1, 0xDEAD5566
  sh a1, 12(s1)
  li a1, 0xBEEF7788
  sh a1, 14(s1)
  lw a0, 12(s1)
  CHECK_EQ a0, 0x77885566, 21
  sb zero, 1(s1)
  lw a0, 0(s1)
  CHECK_EQ a0, 0x89AB00EF, 22

  // Compressed forms, and a load to x0 that still goes out
  li a1, 0x600DF00D
  c.sw a1, 16(s1)
  c.lw a0, 16(s1)
  CHECK_EQ a0, 0x600DF00D, 23
  lw zero, 16(s1)

  // Sixteen words at the top of the memory range, summed back
  li t0, 0
  li t1, 16
  addi t2, s1, 0x700
1:
  slli t3, t0, 8
  add t3, t3, t0
  sw t3, 0(t2)
  addi t0, t0, 1
  addi t2, t2, 4
  bne t0, t1, 1b
  li t0, 0
  li a0, 0
  addi t2, s1, 0x700
2:
  lw t3, 0(t2)
  add a0, a0, t3
  addi t0, t0, 1
  addi t2, t2, 4
  bne t0, t1, 2b
  CHECK_EQ a0, 0x7878, 24

  // Cost: each access holds WB for LATENCY + 1 cycles, the response cycle
  // and the registered commit behind it, whatever else is in flight. The
  // figures are those of a DTCM access plus the stalls.
#define STALL (LATENCY + 1)
  P_START
  lw a0, 0(s1)
  P_CHECK 2 + STALL, 30

  P_START
  lw a0, 0(s1)
  addi a2, a0, 1
  P_CHECK 4 + STALL, 31

  P_START
  sw a1, 0(s1)
  P_CHECK 2 + STALL, 32

  // two in a row stall twice
  P_START
  lw a0, 0(s1)
  lw a2, 4(s1)
  P_CHECK 3 + 2 * STALL, 33

  // a store, then a load two cycles later by the store rule
  P_START
  sw a1, 0(s1)
  lw a0, 4(s1)
  P_CHECK 4 + 2 * STALL, 34

  // as slot B behind an ALU op, and as slot A with one behind it; both
  // partners commit with the access
  P_START
  addi a2, a3, 1
  lw a0, 0(s1)
  P_CHECK 2 + STALL, 35
  P_START
  lw a0, 0(s1)
  addi a2, a3, 1
  P_CHECK 2 + STALL, 36

  // DTCM accesses issue right behind; the freeze keeps them from writing
  P_START
  lw a0, 0(s1)
  lw a2, 0(s2)
  P_CHECK 3 + STALL, 37
  P_START
  lw a0, 0(s1)
  sw a3, 0(s2)
  P_CHECK 3 + STALL, 38

  // A jal in the access's group: its target may issue once two unfrozen
  // cycles lie behind it, and c0 + 4 is the access's WB cycle, so the
  // target issues in the commit cycle after the response
  P_START
  lw a0, 0(s1)
  j 3f
3:
  P_CHECK 4 + STALL, 39

  // A jal one group later: one unfrozen cycle before the stall and the
  // commit cycle make two, so the target issues a cycle after the commit
  P_START
  lw a0, 0(s1)
  addi a2, a3, 1
  j 4f
4:
  P_CHECK 5 + STALL, 40

  // A mispredicted forward branch beside the access: four unfrozen cycles
  P_START
  lw a0, 0(s1)
  beq zero, zero, 5f
5:
  P_CHECK 6 + STALL, 41

  TEST_PASS

  P_BUFFERS
