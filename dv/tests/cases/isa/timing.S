# Cycle costs of the timing rules, measured with mcycle. Each expected delta
# is worked out by hand from the rules; the comments give the issue cycles
# relative to the first mcycle read (issued in cycle c).
#include "ams_test.h"

.macro TIME_BEGIN
  csrr s0, mcycle
.endm

.macro TIME_END expect, code
  csrr s1, mcycle
  sub s1, s1, s0
  CHECK_EQ s1, \expect, \code
.endm

TEST_BEGIN
  la s2, timing_dtcm
  la s3, timing_itcm
  li s4, 5
  li s5, 7

  # ALU pairs: c+1 and c+2, read at c+3
  TIME_BEGIN
  addi a0, s4, 1
  addi a1, s4, 2
  addi a2, s4, 3
  addi a3, s4, 4
  TIME_END 3, 2

  # dependent ALU chain issues one a cycle: c+1 to c+4, read at c+5
  TIME_BEGIN
  addi a0, s4, 1
  addi a0, a0, 1
  addi a0, a0, 1
  addi a0, a0, 1
  TIME_END 5, 3

  # jal: target at c+1+3
  TIME_BEGIN
  j 1f
1:
  TIME_END 4, 4

  # jal as slot B of a pair
  TIME_BEGIN
  addi a0, s4, 1
  j 1f
1:
  TIME_END 4, 5

  # jalr: target at c+1+5
  la t0, 1f
  TIME_BEGIN
  jr t0
1:
  TIME_END 6, 6

  # forward branch taken (mispredict): c+1+5
  TIME_BEGIN
  beq s4, s4, 1f
1:
  TIME_END 6, 7

  # forward branch not taken costs nothing: c+1, read at c+2
  TIME_BEGIN
  bne s4, s4, 1f
1:
  TIME_END 2, 8

  # load use: lw c+1, add c+3, read c+4
  TIME_BEGIN
  lw a1, 0(s2)
  add a2, a1, a1
  TIME_END 4, 9

  # multiply use: mul c+1, add c+4, read c+5
  TIME_BEGIN
  mul a1, s4, s5
  add a2, a1, a1
  TIME_END 5, 10

  # divide: c+1, nothing before c+20
  TIME_BEGIN
  div a1, s5, s4
  TIME_END 20, 11

  # store rule: sw c+1, lw c+3, read c+4
  TIME_BEGIN
  sw s4, 0(s2)
  lw a1, 4(s2)
  TIME_END 4, 12

  # DTCM load with ALU work: c+1 (pair), c+2 (pair), read c+3
  TIME_BEGIN
  lw a1, 0(s2)
  addi a2, s4, 1
  addi a3, s4, 2
  addi a4, s4, 3
  TIME_END 3, 13

  # the same from ITCM freezes c+3, so the read moves to c+4
  TIME_BEGIN
  lw a1, 0(s3)
  addi a2, s4, 1
  addi a3, s4, 2
  addi a4, s4, 3
  TIME_END 4, 14

  # ITCM store at c+1 freezes c+3 and c+4 and refetches from WB (c+4), so
  # the addi beside it is dropped: two addi pair at c+8, the third at c+9,
  # read at c+10
  TIME_BEGIN
  sw s4, 0(s3)
  addi a2, s4, 1
  addi a3, s4, 2
  addi a4, s4, 3
  TIME_END 10, 15

  # ITCM store beside a jalr: the store's refetch drops the jalr, which
  # issues again at c+8, and its target follows at c+13
  la t0, 1f
  TIME_BEGIN
  sw s4, 0(s3)
  jr t0
1:
  TIME_END 13, 16

  # the loop of the timing page: the first bnez misses the BTIC (6 cycles),
  # the next two hit (4 each) and the final not-taken bnez issues 3 cycles
  # into its iteration and costs 4, so the read comes at 1 + 6 + 4 + 4 + 3 + 5
  mv a2, s2
  li a3, 4
  li a1, 0
  TIME_BEGIN
2:
  lw a0, 0(a2)
  addi a2, a2, 4
  add a1, a1, a0
  addi a3, a3, -1
  bnez a3, 2b
  TIME_END 23, 17

  # CSR write without refetch, then with refetch (WB c+4, next at c+8)
  TIME_BEGIN
  csrw mscratch, s4
  TIME_END 2, 18
  TIME_BEGIN
  csrw mie, zero
  TIME_END 8, 19
  TIME_BEGIN
  csrs mstatus, zero
  TIME_END 2, 20

  # fence.i redirects from WB, fence does not
  TIME_BEGIN
  fence.i
  TIME_END 8, 21
  TIME_BEGIN
  fence
  TIME_END 2, 22

  # mret to M-mode: WB c+4, target at c+8
  li t0, AMS_MSTATUS_MPP
  csrs mstatus, t0
  la t0, 1f
  csrw mepc, t0
  TIME_BEGIN
  mret
1:
  TIME_END 8, 23

  # CSR read result use latency 2: csrr c+1, add c+4, read c+5
  TIME_BEGIN
  csrr a1, mscratch
  add a2, a1, a1
  TIME_END 5, 24

  # slot B may not read slot A's result, and a pair holds one load or store
  TIME_BEGIN
  addi a1, s4, 1
  addi a2, a1, 1
  lw a3, 0(s2)
  lw a4, 4(s2)
  TIME_END 4, 25

  # compressed pairs behave the same
  .option push
  .option rvc
  TIME_BEGIN
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  TIME_END 3, 26
  .option pop

  # one multiply a pair: c+1, c+2, read at c+3
  TIME_BEGIN
  mul a1, s4, s5
  mul a2, s4, s5
  TIME_END 3, 30

  # slot B may not write slot A's rd either
  TIME_BEGIN
  addi a1, s4, 1
  addi a1, s5, 1
  TIME_END 3, 31

  # one branch a pair
  TIME_BEGIN
  beq s4, s5, 1f
  bne s4, s4, 1f
1:
  TIME_END 3, 32

  # the store rule holds slot B as well: sw and addi c+1, addi c+2, lw c+3
  TIME_BEGIN
  sw s4, 8(s2)
  addi a1, s4, 1
  addi a2, s4, 1
  lw a3, 12(s2)
  TIME_END 4, 33

  # a divide as slot B still blocks issue until c+20
  TIME_BEGIN
  addi a1, s4, 1
  div a2, s5, s4
  TIME_END 20, 34

  # multiply result as store data: mul c+1, sw c+4, read c+5
  TIME_BEGIN
  mul a1, s4, s5
  sw a1, 16(s2)
  TIME_END 5, 35

  # CSR result into a mispredicted branch: csrr c+1, beq c+4, target c+9
  TIME_BEGIN
  csrr a1, mscratch
  beq a1, a1, 1f
1:
  TIME_END 9, 36

  # ITCM load paired with a jal: the freeze in c+3 delays the target to c+5
  TIME_BEGIN
  lw a1, 0(s3)
  j 1f
1:
  TIME_END 5, 37

  # divide then an ITCM load: div c+1, lw and addi c+20, addi pair c+21,
  # c+22 frozen, read at c+23
  TIME_BEGIN
  div a1, s5, s4
  lw a2, 0(s3)
  addi a3, s4, 1
  addi a4, s4, 1
  addi a5, s4, 1
  TIME_END 23, 38

  # Trap costs, measured by a handler that reads mcycle first and returns
  # to the address in s6
  la t0, timing_trap
  csrw mtvec, t0

  # ecall: WB at c+4, handler's first instruction at c+8
  la s6, 1f
  TIME_BEGIN
  ecall
  TEST_FAIL 27
1:
  CHECK_EQ s1, 8, 28

  # misaligned load as slot B: the same
  la s6, 1f
  TIME_BEGIN
  addi a1, s4, 1
  lw a2, 1(s2)
  TEST_FAIL 40
1:
  CHECK_EQ s1, 8, 41

  # ITCM store then ecall: the store refetches from its WB in c+4, so the
  # ecall issues at c+8 and the handler's first instruction at c+15
  la s6, 1f
  TIME_BEGIN
  sw s4, 0(s3)
  ecall
  TEST_FAIL 42
1:
  CHECK_EQ s1, 15, 43

  # illegal instruction after an ITCM load: c+2, handler at c+9
  la s6, 1f
  TIME_BEGIN
  lw a1, 0(s3)
  .word 0x0000000B
  TEST_FAIL 44
1:
  CHECK_EQ s1, 9, 45
  TEST_PASS

  .align 2
timing_trap:
  csrr s1, mcycle
  sub s1, s1, s0
  csrw mepc, s6
  mret

  .align 3
timing_itcm:
  .word 0, 0

  .data
  .align 3
timing_dtcm:
  .word 1, 2, 3, 4, 5, 6, 7, 8
