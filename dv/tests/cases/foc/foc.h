// Fixed-point field-oriented control step, shared by the target and host builds
#ifndef FOC_H
#define FOC_H

#include <stdint.h>

#define FOC_SINE_BITS 8
#define FOC_SINE_SIZE (1 << FOC_SINE_BITS)
#define FOC_PWM_PERIOD 2000
#define FOC_STEPS 16

// Q15 constants
#define FOC_INV_SQRT3 18919
#define FOC_SQRT3 56756

// PI controller, gains in Q12, integral and limit in Q15
typedef struct {
  int32_t kp;
  int32_t ki;
  int32_t integral;
  int32_t limit;
} foc_pi_t;

typedef struct {
  foc_pi_t pi_d;
  foc_pi_t pi_q;
} foc_state_t;

// Phase currents and references in Q15, angle in 1/65536 of a turn
typedef struct {
  int32_t current_a;
  int32_t current_b;
  uint32_t angle;
  int32_t id_ref;
  int32_t iq_ref;
} foc_input_t;

// Measured d and q currents, voltage commands, PWM compare values
typedef struct {
  int32_t id;
  int32_t iq;
  int32_t vd;
  int32_t vq;
  int32_t duty_a;
  int32_t duty_b;
  int32_t duty_c;
  int32_t sector;
} foc_output_t;

void foc_init(foc_state_t *state);
void foc_make_input(int step, foc_input_t *in);
void foc_step(foc_state_t *restrict state, const foc_input_t *restrict in,
              foc_output_t *restrict out);

#endif
