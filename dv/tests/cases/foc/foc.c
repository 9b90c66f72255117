// FOC step on the hart: outputs checked against the host build, cycles and
// retired instructions measured around every step
// tb-args: +dump=@foc_measure:6
#include "foc.h"
#include "foc_expected.h"

// Read by the testbench at the end: steps, cycles, instructions, errors,
// and the step's predicted-taken transfers that missed the BTIC and its
// mispredicts and jalr
struct {
  uint32_t steps;
  uint32_t cycles;
  uint32_t instructions;
  uint32_t errors;
  uint32_t btic_misses;
  uint32_t ex_redirects;
} foc_measure;

// csrrs rd, mcycle or minstret, x0, written with .insn because the step is
// built for plain rv32imc
static inline uint32_t read_mcycle(void) {
  uint32_t value;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1280" : "=r"(value));
  return value;
}

static inline uint32_t read_minstret(void) {
  uint32_t value;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1278" : "=r"(value));
  return value;
}

// mhpmcounter3 and mhpmcounter4
static inline uint32_t read_btic_misses(void) {
  uint32_t value;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1277" : "=r"(value));
  return value;
}

static inline uint32_t read_ex_redirects(void) {
  uint32_t value;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1276" : "=r"(value));
  return value;
}

static int differs(const foc_output_t *out, const foc_output_t *expected) {
  return out->id != expected->id || out->iq != expected->iq || out->vd != expected->vd ||
         out->vq != expected->vq || out->duty_a != expected->duty_a ||
         out->duty_b != expected->duty_b || out->duty_c != expected->duty_c ||
         out->sector != expected->sector;
}

int main(void) {
  foc_state_t state;
  foc_input_t in;
  foc_output_t out;

  foc_init(&state);
  for (int step = 0; step < FOC_STEPS; step++) {
    uint32_t cycle_start;
    uint32_t retired_start;
    uint32_t retired_end;
    uint32_t cycle_end;
    uint32_t btic_start;
    uint32_t redirect_start;

    foc_make_input(step, &in);
    btic_start = read_btic_misses();
    redirect_start = read_ex_redirects();

    // The minstret reads bracket the step, so only the first read itself is
    // counted with it and is taken off
    cycle_start = read_mcycle();
    retired_start = read_minstret();
    foc_step(&state, &in, &out);
    retired_end = read_minstret();
    cycle_end = read_mcycle();

    foc_measure.btic_misses += read_btic_misses() - btic_start;
    foc_measure.ex_redirects += read_ex_redirects() - redirect_start;
    foc_measure.cycles += cycle_end - cycle_start;
    foc_measure.instructions += retired_end - retired_start - 1;
    if (differs(&out, &foc_expected[step])) foc_measure.errors++;
  }
  foc_measure.steps = FOC_STEPS;

  return foc_measure.errors == 0 ? 1 : 2;
}
