# Smallest program: a few ALU operations and a pass
#include "ams_test.h"

TEST_BEGIN
  li a0, 5
  addi a1, a0, 7
  CHECK_EQ a1, 12, 2
  TEST_PASS
