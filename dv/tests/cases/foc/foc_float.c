// Float FOC step on the hart: outputs checked bit for bit against the host
// build, cycles and retired instructions measured around every step
// tb-args: +dump=@foc_measure:6
#include "foc_float.h"
#include "foc_float_expected.h"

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

static inline uint32_t read_mcycle(void) {
  uint32_t value;
  __asm__ volatile("csrr %0, mcycle" : "=r"(value));
  return value;
}

static inline uint32_t read_minstret(void) {
  uint32_t value;
  __asm__ volatile("csrr %0, minstret" : "=r"(value));
  return value;
}

static inline uint32_t read_btic_misses(void) {
  uint32_t value;
  __asm__ volatile("csrr %0, mhpmcounter3" : "=r"(value));
  return value;
}

static inline uint32_t read_ex_redirects(void) {
  uint32_t value;
  __asm__ volatile("csrr %0, mhpmcounter4" : "=r"(value));
  return value;
}

static inline uint32_t read_fflags(void) {
  uint32_t value;
  __asm__ volatile("csrr %0, fflags" : "=r"(value));
  return value;
}

static int differs(const foc_float_bits_t *out, const foc_float_bits_t *expected) {
  return out->id != expected->id || out->iq != expected->iq || out->vd != expected->vd ||
         out->vq != expected->vq || out->duty_a != expected->duty_a ||
         out->duty_b != expected->duty_b || out->duty_c != expected->duty_c ||
         out->sector != expected->sector;
}

int main(void) {
  foc_float_state_t state;
  foc_float_input_t in;
  foc_float_output_t out;
  foc_float_bits_t bits;

  foc_float_init(&state);
  for (int step = 0; step < FOC_FLOAT_STEPS; step++) {
    uint32_t cycle_start;
    uint32_t retired_start;
    uint32_t retired_end;
    uint32_t cycle_end;
    uint32_t btic_start;
    uint32_t redirect_start;

    foc_float_make_input(step, &in);
    btic_start = read_btic_misses();
    redirect_start = read_ex_redirects();

    // The minstret reads bracket the step, so only the first read itself is
    // counted with it and is taken off
    cycle_start = read_mcycle();
    retired_start = read_minstret();
    foc_float_step(&state, &in, &out);
    retired_end = read_minstret();
    cycle_end = read_mcycle();

    foc_measure.btic_misses += read_btic_misses() - btic_start;
    foc_measure.ex_redirects += read_ex_redirects() - redirect_start;
    foc_measure.cycles += cycle_end - cycle_start;
    foc_measure.instructions += retired_end - retired_start - 1;
    foc_float_bits(&out, &bits);
    if (differs(&bits, &foc_float_expected[step])) foc_measure.errors++;
  }
  foc_measure.steps = FOC_FLOAT_STEPS;

  // The step raises no flag but inexact
  if (read_fflags() & ~1u) foc_measure.errors++;

  return foc_measure.errors == 0 ? 1 : 2;
}
