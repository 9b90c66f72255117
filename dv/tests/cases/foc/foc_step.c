// Fixed-point field-oriented control step: Clarke, Park, two PI loops,
// inverse Park and space-vector PWM
#include "foc.h"

// The hart predicts forward branches not taken, so the compiler must place
// the rare case out of line
#define foc_unlikely(condition) __builtin_expect(!!(condition), 0)

// Sine in Q15 at 256 points a turn, filled by foc_init. A quarter turn and
// one more point are repeated past the end, so the cosine and the upper
// interpolation point are loads at fixed offsets from the sine's entry and no
// index is wrapped. It is writable data, so it lives in DTCM and its loads
// freeze nothing.
#define FOC_COSINE_OFFSET (FOC_SINE_SIZE / 4)
int16_t foc_sine[FOC_SINE_SIZE + FOC_COSINE_OFFSET + 1];

// Sector number from the three sign bits of the reference voltages
int8_t foc_sector_map[8] = {0, 2, 6, 1, 4, 3, 5, 0};

// sin of z quarter turns (z in Q15, 0 to 1) by an odd fifth-order
// polynomial with Q14 coefficients
static int32_t quarter_sine(int32_t z) {
  const int32_t a = 25736;
  const int32_t b = 10583;
  const int32_t c = 1306;
  int32_t z2 = (z * z) >> 15;
  int32_t t = b - ((c * z2) >> 15);
  int32_t y;

  t = a - ((t * z2) >> 15);
  y = (int32_t)(((int64_t)t * z) >> 14);
  return y > 32767 ? 32767 : y;
}

void foc_init(foc_state_t *state) {
  for (int k = 0; k < FOC_SINE_SIZE; k++) {
    int quadrant = k >> 6;
    int32_t z = (k & 63) << 9;
    int32_t value;

    if (quadrant & 1) z = 32768 - z;
    value = quarter_sine(z);
    foc_sine[k] = (int16_t)((quadrant & 2) ? -value : value);
  }
  for (int k = FOC_SINE_SIZE; k < FOC_SINE_SIZE + FOC_COSINE_OFFSET + 1; k++)
    foc_sine[k] = foc_sine[k - FOC_SINE_SIZE];

  state->pi_d.kp = 2800;
  state->pi_d.ki = 410;
  state->pi_d.integral = 0;
  state->pi_d.limit = 18000;
  state->pi_q.kp = 3300;
  state->pi_q.ki = 520;
  state->pi_q.integral = 0;
  state->pi_q.limit = 26000;
}

// Interpolated sine of an angle in 1/65536 of a turn
static int32_t sine_of(uint32_t angle) {
  const int16_t *entry = &foc_sine[(angle >> 8) & (FOC_SINE_SIZE - 1)];
  int32_t fraction = angle & 0xff;

  return entry[0] + (((entry[1] - entry[0]) * fraction) >> 8);
}

// Fixed inputs: a rotating current vector and a stepped torque reference
void foc_make_input(int step, foc_input_t *in) {
  uint32_t angle = (uint32_t)(step * 5237 + 1200) & 0xffff;
  int32_t magnitude = 9000 + step * 700;

  in->angle = angle;
  in->current_a = (sine_of(angle + 25000) * magnitude) >> 15;
  in->current_b = (sine_of(angle + 25000 - 21845) * magnitude) >> 15;
  in->id_ref = (step & 4) ? 3000 : 0;
  in->iq_ref = 6000 + step * 1900;
}

// Negative exactly when value lies outside -limit to limit. ORed over a
// group, one sign test covers every limit in it.
static inline int32_t outside(int32_t value, int32_t limit) {
  return (value + limit) | (limit - value);
}

// Branch-free maximum and minimum. The values compared stay within a few
// times 2^15, so a - b cannot overflow and its sign orders a and b.
static inline int32_t max_of(int32_t a, int32_t b) {
  int32_t difference = a - b;

  return a - (difference & (difference >> 31));
}

static inline int32_t min_of(int32_t a, int32_t b) {
  int32_t difference = a - b;

  return b + (difference & (difference >> 31));
}

static inline int32_t saturate(int32_t value, int32_t limit) {
  return max_of(min_of(value, limit), -limit);
}

static inline int32_t duty_of(int32_t voltage) {
  return FOC_PWM_PERIOD / 2 + ((voltage * (FOC_PWM_PERIOD / 2)) >> 15);
}

static inline int32_t limit_duty(int32_t duty) {
  return min_of(max_of(duty, 0), FOC_PWM_PERIOD);
}

// The limits are rarely reached, so the common path assumes that no
// integral, voltage or duty is limited and one unlikely branch a group checks
// that. The out-of-line path redoes the group with every limit applied and
// stores again. Without branches inside a group, the compiler can interleave
// the d and q loops.
void foc_step(foc_state_t *restrict state, const foc_input_t *restrict in,
              foc_output_t *restrict out) {
  // Inputs and controller state
  uint32_t angle = in->angle;
  int32_t current_a = in->current_a;
  int32_t current_b = in->current_b;
  int32_t id_ref = in->id_ref;
  int32_t iq_ref = in->iq_ref;
  int32_t kp_d = state->pi_d.kp;
  int32_t ki_d = state->pi_d.ki;
  int32_t integral_d = state->pi_d.integral;
  int32_t limit_d = state->pi_d.limit;
  int32_t kp_q = state->pi_q.kp;
  int32_t ki_q = state->pi_q.ki;
  int32_t integral_q = state->pi_q.integral;
  int32_t limit_q = state->pi_q.limit;

  // Sine and cosine share the table entry and the fraction
  const int16_t *entry = &foc_sine[(angle >> 8) & (FOC_SINE_SIZE - 1)];
  int32_t fraction = angle & 0xff;
  int32_t sine_low = entry[0];
  int32_t sine_high = entry[1];
  int32_t cosine_low = entry[FOC_COSINE_OFFSET];
  int32_t cosine_high = entry[FOC_COSINE_OFFSET + 1];
  int32_t sine = sine_low + (((sine_high - sine_low) * fraction) >> 8);
  int32_t cosine = cosine_low + (((cosine_high - cosine_low) * fraction) >> 8);

  // Clarke
  int32_t alpha = current_a;
  int32_t beta = ((current_a + 2 * current_b) * FOC_INV_SQRT3) >> 15;

  // Park
  int32_t id = (alpha * cosine + beta * sine) >> 15;
  int32_t iq = (beta * cosine - alpha * sine) >> 15;

  out->id = id;
  out->iq = iq;

  // Current loops
  int32_t error_d = id_ref - id;
  int32_t error_q = iq_ref - iq;
  int32_t proportional_d = (kp_d * error_d) >> 12;
  int32_t proportional_q = (kp_q * error_q) >> 12;
  int32_t sum_d = integral_d + ((ki_d * error_d) >> 12);
  int32_t sum_q = integral_q + ((ki_q * error_q) >> 12);
  int32_t vd = proportional_d + sum_d;
  int32_t vq = proportional_q + sum_q;

  state->pi_d.integral = sum_d;
  state->pi_q.integral = sum_q;
  out->vd = vd;
  out->vq = vq;
  if (foc_unlikely((outside(sum_d, limit_d) | outside(sum_q, limit_q) | outside(vd, limit_d) |
                    outside(vq, limit_q)) < 0)) {
    integral_d = saturate(sum_d, limit_d);
    integral_q = saturate(sum_q, limit_q);
    vd = saturate(proportional_d + integral_d, limit_d);
    vq = saturate(proportional_q + integral_q, limit_q);
    state->pi_d.integral = integral_d;
    state->pi_q.integral = integral_q;
    out->vd = vd;
    out->vq = vq;
  }

  // Inverse Park
  int32_t v_alpha = (vd * cosine - vq * sine) >> 15;
  int32_t v_beta = (vd * sine + vq * cosine) >> 15;

  // Phase voltages and sector
  int32_t scaled_alpha = (v_alpha * FOC_SQRT3) >> 15;
  int32_t scaled_beta = (v_beta * FOC_SQRT3) >> 15;
  int32_t va = v_alpha;
  int32_t vb = (scaled_beta - v_alpha) >> 1;
  int32_t vc = (-v_alpha - scaled_beta) >> 1;
  int sign_bits = (v_beta > 0) | (((scaled_alpha - v_beta) > 0) << 1) | (((-scaled_alpha - v_beta) > 0) << 2);

  // Min-max injection centres the three duty cycles
  int32_t high = max_of(max_of(va, vb), vc);
  int32_t low = min_of(min_of(va, vb), vc);
  int32_t offset = -((high + low) >> 1);
  int32_t duty_a = duty_of(va + offset);
  int32_t duty_b = duty_of(vb + offset);
  int32_t duty_c = duty_of(vc + offset);

  out->duty_a = duty_a;
  out->duty_b = duty_b;
  out->duty_c = duty_c;
  out->sector = foc_sector_map[sign_bits];

  if (foc_unlikely((duty_a | (FOC_PWM_PERIOD - duty_a) | duty_b | (FOC_PWM_PERIOD - duty_b) |
                    duty_c | (FOC_PWM_PERIOD - duty_c)) < 0)) {
    out->duty_a = limit_duty(duty_a);
    out->duty_b = limit_duty(duty_b);
    out->duty_c = limit_duty(duty_c);
  }
}
