// Single-precision field-oriented control step, shared by the target and host builds
#ifndef FOC_FLOAT_H
#define FOC_FLOAT_H

#include <stdint.h>

#define FOC_FLOAT_STEPS 16
#define FOC_FLOAT_PWM_PERIOD 2000

// PI controller on per-unit currents and voltages
typedef struct {
  float kp;
  float ki;
  float integral;
  float limit;
} foc_float_pi_t;

typedef struct {
  foc_float_pi_t pi_d;
  foc_float_pi_t pi_q;
  float voltage_limit;
} foc_float_state_t;

// Phase currents and references per unit, angle in turns (0 to 1)
typedef struct {
  float current_a;
  float current_b;
  float angle;
  float id_ref;
  float iq_ref;
} foc_float_input_t;

// Measured d and q currents, voltage commands, PWM compare values
typedef struct {
  float id;
  float iq;
  float vd;
  float vq;
  int32_t duty_a;
  int32_t duty_b;
  int32_t duty_c;
  int32_t sector;
} foc_float_output_t;

// The same outputs with each float as its bit pattern, for the expected table
typedef struct {
  uint32_t id;
  uint32_t iq;
  uint32_t vd;
  uint32_t vq;
  int32_t duty_a;
  int32_t duty_b;
  int32_t duty_c;
  int32_t sector;
} foc_float_bits_t;

void foc_float_init(foc_float_state_t *state);
void foc_float_make_input(int step, foc_float_input_t *in);
void foc_float_step(foc_float_state_t *restrict state, const foc_float_input_t *restrict in,
                    foc_float_output_t *restrict out);
void foc_float_bits(const foc_float_output_t *out, foc_float_bits_t *bits);

#endif
