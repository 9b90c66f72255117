// Fixed-point field-oriented control step: Clarke, Park, two PI loops,
// inverse Park and space-vector PWM
#include "foc.h"

// Quarter-wave sine in Q15 at 256 points a turn, filled by foc_init. It is
// writable data, so it lives in DTCM and its loads freeze nothing.
int16_t foc_sine[FOC_SINE_SIZE];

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
  uint32_t index = (angle >> 8) & (FOC_SINE_SIZE - 1);
  int32_t fraction = angle & 0xff;
  int32_t low = foc_sine[index];
  int32_t high = foc_sine[(index + 1) & (FOC_SINE_SIZE - 1)];

  return low + (((high - low) * fraction) >> 8);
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

static int32_t saturate(int32_t value, int32_t limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

static int32_t pi_update(foc_pi_t *pi, int32_t reference, int32_t measured) {
  int32_t error = reference - measured;
  int32_t proportional = (pi->kp * error) >> 12;

  pi->integral = saturate(pi->integral + ((pi->ki * error) >> 12), pi->limit);
  return saturate(proportional + pi->integral, pi->limit);
}

static int32_t duty_of(int32_t voltage) {
  int32_t duty = FOC_PWM_PERIOD / 2 + ((voltage * (FOC_PWM_PERIOD / 2)) >> 15);

  if (duty < 0) return 0;
  if (duty > FOC_PWM_PERIOD) return FOC_PWM_PERIOD;
  return duty;
}

void foc_step(foc_state_t *state, const foc_input_t *in, foc_output_t *out) {
  int32_t sine = sine_of(in->angle);
  int32_t cosine = sine_of(in->angle + 16384);

  // Clarke
  int32_t alpha = in->current_a;
  int32_t beta = ((in->current_a + 2 * in->current_b) * FOC_INV_SQRT3) >> 15;

  // Park
  int32_t id = (alpha * cosine + beta * sine) >> 15;
  int32_t iq = (beta * cosine - alpha * sine) >> 15;

  // Current loops
  int32_t vd = pi_update(&state->pi_d, in->id_ref, id);
  int32_t vq = pi_update(&state->pi_q, in->iq_ref, iq);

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
  int32_t high = va > vb ? va : vb;
  int32_t low = va < vb ? va : vb;
  int32_t offset;

  if (vc > high) high = vc;
  if (vc < low) low = vc;
  offset = -((high + low) >> 1);

  out->id = id;
  out->iq = iq;
  out->vd = vd;
  out->vq = vq;
  out->duty_a = duty_of(va + offset);
  out->duty_b = duty_of(vb + offset);
  out->duty_c = duty_of(vc + offset);
  out->sector = foc_sector_map[sign_bits];
}
