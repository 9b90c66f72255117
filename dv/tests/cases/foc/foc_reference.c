// Host build of the FOC step: prints the expected outputs as a C header
#include <stdio.h>

#include "foc.h"

int main(void) {
  foc_state_t state;
  foc_input_t in;
  foc_output_t out;

  foc_init(&state);
  printf("// Expected FOC outputs, written by the host build of the same step\n");
  printf("static const foc_output_t foc_expected[FOC_STEPS] = {\n");
  for (int step = 0; step < FOC_STEPS; step++) {
    foc_make_input(step, &in);
    foc_step(&state, &in, &out);
    printf("  {%ld, %ld, %ld, %ld, %ld, %ld, %ld, %ld},\n", (long)out.id, (long)out.iq, (long)out.vd,
           (long)out.vq, (long)out.duty_a, (long)out.duty_b, (long)out.duty_c, (long)out.sector);
  }
  printf("};\n");
  return 0;
}
