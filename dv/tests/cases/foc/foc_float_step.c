// Single-precision field-oriented control step: Clarke, Park, two PI loops,
// inverse Park and space-vector PWM
#include "foc_float.h"

#define FOC_INV_SQRT3 0.57735026f
#define FOC_HALF_SQRT3 0.8660254f
#define FOC_SQRT3 1.7320508f

// Sector number from the three sign bits of the reference voltages
static const int8_t foc_float_sector_map[8] = {0, 2, 6, 1, 4, 3, 5, 0};

// Every multiply-add that should fuse is written as fmaf, and the builds
// turn contraction off, so the host and the hart round the same operations
// and their results agree bit for bit.
static inline float fused(float a, float b, float c) {
  return __builtin_fmaf(a, b, c);
}

static inline float clamp(float value, float limit) {
  return __builtin_fminf(__builtin_fmaxf(value, -limit), limit);
}

static inline int32_t duty_of(float count) {
  return (int32_t)__builtin_fminf(__builtin_fmaxf(count, 0.0f), (float)FOC_FLOAT_PWM_PERIOD);
}

// Sine and cosine of an angle in turns: the quadrant from the integer part
// of four times the angle, then polynomials in the fraction z for sin and
// cos of z quarter turns
static void sine_cosine(float turns, float *sine, float *cosine) {
  float quarters = turns * 4.0f;
  int32_t quadrant = (int32_t)quarters;
  float z = quarters - (float)quadrant;
  float z2 = z * z;
  float s = fused(fused(fused(fused(1.6044e-4f, z2, -4.6817e-3f), z2, 7.96926e-2f), z2, -0.645964f),
                  z2, 1.5707963f) * z;
  float c = fused(fused(fused(fused(9.19e-4f, z2, -2.08635e-2f), z2, 0.2536695f), z2, -1.2337006f),
                  z2, 1.0f);
  float swapped_s = (quadrant & 1) ? c : s;
  float swapped_c = (quadrant & 1) ? -s : c;

  *sine = (quadrant & 2) ? -swapped_s : swapped_s;
  *cosine = (quadrant & 2) ? -swapped_c : swapped_c;
}

void foc_float_init(foc_float_state_t *state) {
  state->pi_d.kp = 0.68f;
  state->pi_d.ki = 0.1f;
  state->pi_d.integral = 0.0f;
  state->pi_d.limit = 0.55f;
  state->pi_q.kp = 0.81f;
  state->pi_q.ki = 0.125f;
  state->pi_q.integral = 0.0f;
  state->pi_q.limit = 0.8f;
  state->voltage_limit = 0.9f;
}

// Fixed inputs: a rotating current vector and a stepped torque reference
void foc_float_make_input(int step, foc_float_input_t *in) {
  float angle = (float)((step * 5237 + 1200) & 0xffff) * (1.0f / 65536.0f);
  float magnitude = 0.27f + 0.021f * (float)step;
  float phase_a = (float)((step * 5237 + 26200) & 0xffff) * (1.0f / 65536.0f);
  float phase_b = (float)((step * 5237 + 4355) & 0xffff) * (1.0f / 65536.0f);
  float sine;
  float cosine;

  in->angle = angle;
  sine_cosine(phase_a, &sine, &cosine);
  in->current_a = sine * magnitude;
  sine_cosine(phase_b, &sine, &cosine);
  in->current_b = sine * magnitude;
  in->id_ref = (step & 4) ? 0.09f : 0.0f;
  in->iq_ref = 0.18f + 0.058f * (float)step;
}

void foc_float_step(foc_float_state_t *restrict state, const foc_float_input_t *restrict in,
                    foc_float_output_t *restrict out) {
  float sine;
  float cosine;

  sine_cosine(in->angle, &sine, &cosine);

  // Clarke
  float alpha = in->current_a;
  float beta = (in->current_a + 2.0f * in->current_b) * FOC_INV_SQRT3;

  // Park
  float id = fused(alpha, cosine, beta * sine);
  float iq = fused(beta, cosine, -(alpha * sine));

  out->id = id;
  out->iq = iq;

  // Current loops with clamped integrals
  float error_d = in->id_ref - id;
  float error_q = in->iq_ref - iq;
  float integral_d = clamp(fused(state->pi_d.ki, error_d, state->pi_d.integral), state->pi_d.limit);
  float integral_q = clamp(fused(state->pi_q.ki, error_q, state->pi_q.integral), state->pi_q.limit);
  float vd = clamp(fused(state->pi_d.kp, error_d, integral_d), state->pi_d.limit);
  float vq = clamp(fused(state->pi_q.kp, error_q, integral_q), state->pi_q.limit);

  state->pi_d.integral = integral_d;
  state->pi_q.integral = integral_q;

  // Voltage vector limited to a circle. The magnitude is never below the
  // floor, so the divide always has a normal divisor.
  float magnitude = __builtin_sqrtf(fused(vd, vd, vq * vq));
  float scale = __builtin_fminf(1.0f, state->voltage_limit / __builtin_fmaxf(magnitude, 1e-6f));

  vd *= scale;
  vq *= scale;
  out->vd = vd;
  out->vq = vq;

  // Inverse Park
  float v_alpha = fused(vd, cosine, -(vq * sine));
  float v_beta = fused(vd, sine, vq * cosine);

  // Phase voltages and sector
  float va = v_alpha;
  float vb = fused(FOC_HALF_SQRT3, v_beta, -0.5f * v_alpha);
  float vc = fused(-FOC_HALF_SQRT3, v_beta, -0.5f * v_alpha);
  float scaled_alpha = FOC_SQRT3 * v_alpha;
  int sign_bits = (v_beta > 0.0f) | ((scaled_alpha - v_beta > 0.0f) << 1) |
                  ((-scaled_alpha - v_beta > 0.0f) << 2);

  // Min-max injection centres the three duty cycles, which are truncated to
  // compare values after the clamp to the period
  float high = __builtin_fmaxf(__builtin_fmaxf(va, vb), vc);
  float low = __builtin_fminf(__builtin_fminf(va, vb), vc);
  float offset = -0.5f * (high + low);
  const float half = 0.5f * FOC_FLOAT_PWM_PERIOD;

  out->duty_a = duty_of(fused(va + offset, half, half));
  out->duty_b = duty_of(fused(vb + offset, half, half));
  out->duty_c = duty_of(fused(vc + offset, half, half));
  out->sector = foc_float_sector_map[sign_bits];
}

void foc_float_bits(const foc_float_output_t *out, foc_float_bits_t *bits) {
  __builtin_memcpy(&bits->id, &out->id, 4);
  __builtin_memcpy(&bits->iq, &out->iq, 4);
  __builtin_memcpy(&bits->vd, &out->vd, 4);
  __builtin_memcpy(&bits->vq, &out->vq, 4);
  bits->duty_a = out->duty_a;
  bits->duty_b = out->duty_b;
  bits->duty_c = out->duty_c;
  bits->sector = out->sector;
}
