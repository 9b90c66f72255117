// Sign injection copies rs1 whatever it holds, NaNs included: the payload
// and the quiet bit stay, the sign is replaced, and no flag is raised
#include "fpu.h"

  TEST_BEGIN
  // fneg.s, fabs.s and fmv.s on a quiet NaN with a payload
  CHECK_RR fsgnjn.s, 0x7FC01234, 0x7FC01234, 0xFFC01234, 0, 2
  CHECK_RR fsgnjx.s, 0xFFC01234, 0xFFC01234, 0x7FC01234, 0, 3
  CHECK_RR fsgnj.s, 0xFFC01234, 0xFFC01234, 0xFFC01234, 0, 4
  li a1, 0x7FC01234
  fneg.s a0, a1
  CHECK_RESULT 0xFFC01234, 0, 5

  // Signaling NaNs stay signaling and raise no NV
  CHECK_RR fsgnj.s, 0x7F800001, 0x80000000, 0xFF800001, 0, 10
  CHECK_RR fsgnjn.s, 0x7FA00000, 0x3F800000, 0xFFA00000, 0, 11
  CHECK_RR fsgnjx.s, 0xFFBFFFFF, 0xBF800000, 0x7FBFFFFF, 0, 12
  CHECK_RR fsgnj.s, 0xFF800001, 0x7FA00000, 0x7F800001, 0, 13
  CHECK_RR fsgnjx.s, 0x7F800001, 0xFFC00000, 0xFF800001, 0, 14

  // Infinities, zeros and subnormals
  CHECK_RR fsgnjn.s, 0x7F800000, 0x7F800000, 0xFF800000, 0, 20
  CHECK_RR fsgnjx.s, 0x80000000, 0x80000000, 0x00000000, 0, 21
  CHECK_RR fsgnj.s, 0x00000001, 0xFFC00000, 0x80000001, 0, 22
  CHECK_RR fsgnjn.s, 0x807FFFFF, 0x807FFFFF, 0x007FFFFF, 0, 23

  // The same with rd equal to a source and with x0, which reads +0
  li a1, 0x7FA00000
  fsgnjn.s a1, a1, a1
  CHECK_EQ a1, 0xFFA00000, 30
  li a2, 0xFFC05678
  fsgnjx.s a2, a2, zero
  CHECK_EQ a2, 0xFFC05678, 31
  fsgnjn.s a0, zero, zero
  CHECK_RESULT 0x80000000, 0, 32
  li a1, 0x7FC01234
  fsgnj.s zero, a1, a1
  CHECK_EQ zero, 0, 33

  // A set flag stays set: sign injection adds nothing to it
  li a1, 0x7FA00000
  li a2, 0x3F800000
  fadd.s a0, a1, a2
  fsgnjn.s a0, a1, a1
  fsgnjx.s a3, a1, a2
  csrr a4, fflags
  CHECK_EQ a4, FFLAGS_NV, 40
  CHECK_EQ a0, 0xFFA00000, 41
  CHECK_EQ a3, 0x7FA00000, 42
  TEST_PASS
