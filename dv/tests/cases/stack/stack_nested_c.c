// Plain C handlers behind a call and mret wrapper, nested three deep by
// priority: A (priority 3) is preempted by B (6), which is preempted by C
// (9). Each handler checks its own frame and the CSRs, sets MIE, and runs a
// sum loop whose results it checks against closed forms, so a register that
// a nested entry failed to save or restore shows as a wrong sum.
// tb-args: +irq=900:1:1,901:1:0,1200:2:1,1201:2:0,1500:3:1,1501:3:0
#include <stdint.h>

#include "ams_test.h"
#include "stack.h"

#define CSR_WRITE(csr, value) __asm__ volatile("csrw " #csr ", %0" : : "r"(value))
#define CSR_SET(csr, value) __asm__ volatile("csrs " #csr ", %0" : : "r"(value))
#define CSR_CLEAR(csr, value) __asm__ volatile("csrc " #csr ", %0" : : "r"(value))

#define C_ITERATIONS 60

enum { ID_A = 1, ID_B = 2, ID_C = 3 };

struct sums {
  uint32_t count;
  uint32_t linear;
  uint32_t square;
  uint32_t cube;
};

volatile uint32_t order[8];
volatile uint32_t order_count;
volatile uint32_t done_b;
volatile uint32_t done_c;
volatile uint32_t failure;

void wrapper_a(void);
void wrapper_b(void);
void wrapper_c(void);
void irq_unexpected(void);

const uint32_t vectors[4] __attribute__((aligned(4))) = {
    (uint32_t)irq_unexpected, (uint32_t)wrapper_a, (uint32_t)wrapper_b, (uint32_t)wrapper_c};

// The wrapper hands the frame base to the C handler, then returns with the
// stacked mret
__asm__(
    "  .text\n"
    "  .balign 4\n"
    "wrapper_a:\n"
    "  mv a0, sp\n"
    "  call handler_a\n"
    "  mret\n"
    "  .balign 4\n"
    "wrapper_b:\n"
    "  mv a0, sp\n"
    "  call handler_b\n"
    "  mret\n"
    "  .balign 4\n"
    "wrapper_c:\n"
    "  mv a0, sp\n"
    "  call handler_c\n"
    "  mret\n"
    "  .balign 4\n"
    "irq_unexpected:\n"
    "  csrr t6, 0xBC9\n"
    "  addi t6, t6, 0x200\n"
    "  la t5, tohost\n"
    "  sw t6, 0(t5)\n"
    "1:\n"
    "  j 1b\n");

static void fail(uint32_t code) {
  if (failure == 0) failure = code;
  ams_tohost(code);
}

static void record(uint32_t id) {
  order[order_count] = id;
  order_count = order_count + 1;
}

// One step of the sums, kept in registers across the loop
#define SUM_STEP(s)                   \
  do {                                \
    uint32_t i_ = (s).count;          \
    (s).linear += i_;                 \
    (s).square += i_ * i_;            \
    (s).cube += i_ * i_ * i_;         \
    (s).count = i_ + 1;               \
  } while (0)

// Closed forms, which hold modulo 2^32 as well
static void check_sums(const struct sums *s, uint32_t code) {
  uint32_t n = s->count;
  uint32_t pairs = n * (n - 1);

  if (2 * s->linear != pairs) fail(code);
  if (6 * s->square != pairs * (2 * n - 1)) fail(code + 1);
  if (4 * s->cube != pairs * pairs) fail(code + 2);
}

static void check_frame(const uint32_t *frame, uint32_t status, uint32_t level, uint32_t code) {
  if (frame[FR_MEPC / 4] != AMS_CSR_READ(mepc)) fail(code);
  if (frame[FR_STATUS / 4] != status) fail(code + 1);
  if (frame[FR_ZERO / 4] != 0) fail(code + 2);
  if (AMS_CSR_READ(0x7C9) != (MSTACK_EN | MSTACK_FRAME)) fail(code + 3);
  if (AMS_CSR_READ(0xBC7) != level) fail(code + 4);
  if ((AMS_CSR_READ(mstatus) & (AMS_MSTATUS_MIE | AMS_MSTATUS_MPIE | AMS_MSTATUS_MPP)) !=
      (AMS_MSTATUS_MPIE | AMS_MSTATUS_MPP))
    fail(code + 5);
}

// After a nested return the handler runs on at its own level with MIE set
static void check_resumed(uint32_t level, uint32_t code) {
  if (AMS_CSR_READ(0x7C9) != (MSTACK_EN | MSTACK_FRAME)) fail(code);
  if (AMS_CSR_READ(0xBC7) != level) fail(code + 1);
  if ((AMS_CSR_READ(mstatus) & AMS_MSTATUS_MIE) == 0) fail(code + 2);
}

void handler_a(const uint32_t *frame) {
  struct sums s = {0, 0, 0, 0};

  check_frame(frame, STATUS_WORD(1, PRIV_M, 0, 0, 0, 0, 0, PRIV_M), 0x03, 0x10);
  record(ID_A);
  CSR_SET(mstatus, AMS_MSTATUS_MIE);
  while (!done_b) SUM_STEP(s);
  check_resumed(0x03, 0x18);
  check_sums(&s, 0x1C);
  if (s.count < 10) fail(0x1F);
  record(0x10 | ID_A);
}

void handler_b(const uint32_t *frame) {
  struct sums s = {0, 0, 0, 0};

  check_frame(frame, STATUS_WORD(1, PRIV_M, 3, 0, 1, 0, 1, PRIV_M), 0x36, 0x20);
  record(ID_B);
  CSR_SET(mstatus, AMS_MSTATUS_MIE);
  while (!done_c) SUM_STEP(s);
  check_resumed(0x36, 0x28);
  check_sums(&s, 0x2C);
  if (s.count < 10) fail(0x2F);
  record(0x10 | ID_B);
  done_b = 1;
}

void handler_c(const uint32_t *frame) {
  struct sums s = {0, 0, 0, 0};

  check_frame(frame, STATUS_WORD(1, PRIV_M, 6, 3, 1, 0, 1, PRIV_M), 0x69, 0x30);
  record(ID_C);
  CSR_SET(mstatus, AMS_MSTATUS_MIE);
  while (s.count < C_ITERATIONS) SUM_STEP(s);
  check_sums(&s, 0x3C);
  record(0x10 | ID_C);
  done_c = 1;
}

int main(void) {
  static const uint32_t expected[6] = {ID_A, ID_B, ID_C, 0x10 | ID_C, 0x10 | ID_B, 0x10 | ID_A};
  struct sums s = {0, 0, 0, 0};

  // Sources 1 to 3 edge-triggered at priorities 3, 6 and 9
  CSR_WRITE(0xBC8, (uint32_t)vectors);
  CSR_WRITE(0xBC4, 0xe);
  CSR_WRITE(0xBD0, 0x9630);
  CSR_WRITE(0xBC0, 0xe);
  CSR_WRITE(mie, 0x800);
  CSR_WRITE(0x7C9, MSTACK_EN);
  CSR_CLEAR(mstatus, AMS_MSTATUS_MPIE | AMS_MSTATUS_MIE);
  CSR_SET(mstatus, AMS_MSTATUS_MPP);
  CSR_SET(mstatus, AMS_MSTATUS_MIE);

  while (!done_b) SUM_STEP(s);
  check_sums(&s, 0x40);

  if (order_count != 6) return 0x50;
  for (uint32_t k = 0; k < 6; k++) {
    if (order[k] != expected[k]) return 0x51 + k;
  }
  if (failure != 0) return failure;
  if (AMS_CSR_READ(0x7C9) != MSTACK_EN) return 0x58;
  if (AMS_CSR_READ(0xBC7) != 0) return 0x59;
  if ((AMS_CSR_READ(mstatus) & (AMS_MSTATUS_MIE | AMS_MSTATUS_MPIE | AMS_MSTATUS_MPP)) !=
      (AMS_MSTATUS_MIE | AMS_MSTATUS_MPP))
    return 0x5A;
  return AMS_PASS;
}
