// Host build of the float FOC step: prints the expected outputs as a C header
#include <fenv.h>
#include <float.h>
#include <stdio.h>

#include "foc_float.h"

// Both builds must round every float operation to single precision
#if FLT_EVAL_METHOD != 0
#error "the host evaluates float expressions in a wider format"
#endif

int main(void) {
  foc_float_state_t state;
  foc_float_input_t in;
  foc_float_output_t out;
  foc_float_bits_t bits;

  feclearexcept(FE_ALL_EXCEPT);
  foc_float_init(&state);
  printf("// Expected float FOC outputs, written by the host build of the same step\n");
  printf("static const foc_float_bits_t foc_float_expected[FOC_FLOAT_STEPS] = {\n");
  for (int step = 0; step < FOC_FLOAT_STEPS; step++) {
    foc_float_make_input(step, &in);
    foc_float_step(&state, &in, &out);
    foc_float_bits(&out, &bits);
    printf("  {0x%08lx, 0x%08lx, 0x%08lx, 0x%08lx, %ld, %ld, %ld, %ld},  // %g %g %g %g\n",
           (unsigned long)bits.id, (unsigned long)bits.iq, (unsigned long)bits.vd,
           (unsigned long)bits.vq, (long)bits.duty_a, (long)bits.duty_b, (long)bits.duty_c,
           (long)bits.sector, out.id, out.iq, out.vd, out.vq);
  }
  printf("};\n");

  // The hart's run checks that fflags holds nothing but NX
  if (fetestexcept(FE_INVALID | FE_DIVBYZERO | FE_OVERFLOW | FE_UNDERFLOW)) {
    fprintf(stderr, "foc_float_reference: the step raised a flag other than inexact\n");
    return 1;
  }
  return 0;
}
