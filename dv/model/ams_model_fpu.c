/* Single-precision arithmetic of the reference model, integer only */
#include "ams_model_fpu.h"

#define SIGN_BIT 0x80000000u
#define EXP_MASK 0x7F800000u
#define MAN_MASK 0x007FFFFFu
#define QUIET_BIT 0x00400000u
#define HIDDEN_BIT 0x00800000u
#define LARGEST_FINITE 0x7F7FFFFFu
#define INFINITY_BITS 0x7F800000u
#define EXP_BIAS 127
#define MAN_BITS 23

/* Operand classes */
enum fp_kind { KIND_ZERO, KIND_FINITE, KIND_INF, KIND_QNAN, KIND_SNAN };

typedef struct {
  int sign;
  int kind;
  int exp;       /* value = sig * 2^exp for finite operands */
  uint64_t sig;
} fp_value;

static fp_value unpack(uint32_t bits) {
  fp_value value;
  unsigned biased = (bits & EXP_MASK) >> MAN_BITS;
  uint32_t man = bits & MAN_MASK;

  value.sign = (int)(bits >> 31);
  value.exp = 0;
  value.sig = 0;
  if (biased == 0xFF) {
    if (man == 0)
      value.kind = KIND_INF;
    else
      value.kind = (man & QUIET_BIT) ? KIND_QNAN : KIND_SNAN;
  } else if (biased == 0) {
    value.kind = man ? KIND_FINITE : KIND_ZERO;
    value.sig = man;
    value.exp = 1 - EXP_BIAS - MAN_BITS;
  } else {
    value.kind = KIND_FINITE;
    value.sig = man | HIDDEN_BIT;
    value.exp = (int)biased - EXP_BIAS - MAN_BITS;
  }
  return value;
}

static int is_nan(const fp_value *value) {
  return value->kind == KIND_QNAN || value->kind == KIND_SNAN;
}

static int is_snan(const fp_value *value) { return value->kind == KIND_SNAN; }

static uint32_t signed_zero(int sign) { return sign ? SIGN_BIT : 0; }

static uint32_t signed_infinity(int sign) { return (sign ? SIGN_BIT : 0) | INFINITY_BITS; }

static int msb_index(uint64_t x) {
  int index = 0;
  while (x >>= 1)
    index++;
  return index;
}

/* Shift right, ORing every bit shifted out into bit 0 */
static uint64_t shift_right_jam(uint64_t x, int amount) {
  if (amount <= 0)
    return x;
  if (amount >= 64)
    return x != 0;
  return (x >> amount) | ((x & ((UINT64_C(1) << amount) - 1)) != 0);
}

/* Rounding increment for quotient q with the two bits below it in low2 (the
   half bit and a sticky bit) */
static int round_up(int sign, int rm, uint64_t q, unsigned low2) {
  switch (rm) {
    case AMS_FPU_RNE:
      return low2 > 2 || (low2 == 2 && (q & 1));
    case AMS_FPU_RTZ:
      return 0;
    case AMS_FPU_RDN:
      return sign && low2 != 0;
    case AMS_FPU_RUP:
      return !sign && low2 != 0;
    default:
      return low2 >= 2;
  }
}

/* Round x / 2^amount to an integer by rm */
static uint64_t round_shift(uint64_t x, int amount, int sign, int rm, int *inexact) {
  uint64_t q;
  unsigned low2;

  if (amount <= 0) {
    *inexact = 0;
    return x;
  }
  if (amount == 1) {
    q = x >> 1;
    low2 = (unsigned)(x & 1) << 1;
  } else {
    uint64_t y = shift_right_jam(x, amount - 2);
    q = y >> 2;
    low2 = (unsigned)(y & 3);
  }
  *inexact = low2 != 0;
  return q + (uint64_t)round_up(sign, rm, q, low2);
}

/* Round sig * 2^exp to binary32. Bit 0 of sig may be a sticky bit, in which
   case sig must hold at least two bits below the result's last bit. */
static uint32_t round_pack(int sign, int exp, uint64_t sig, int rm, uint32_t *flags) {
  int top = msb_index(sig);
  int biased;
  int tiny;
  int inexact;
  int unused;
  uint64_t q;
  uint64_t magnitude;

  /* normalize to bit 62 */
  if (top > 62) {
    sig = shift_right_jam(sig, top - 62);
    exp += top - 62;
  } else {
    sig <<= 62 - top;
    exp -= 62 - top;
  }
  biased = exp + 62 + EXP_BIAS;

  /* tininess after rounding, as with an unbounded exponent */
  tiny = biased < 0 ||
         (biased == 0 && round_shift(sig, 62 - MAN_BITS, sign, rm, &unused) < (UINT64_C(1) << 24));

  if (biased >= 1) {
    q = round_shift(sig, 62 - MAN_BITS, sign, rm, &inexact);
    magnitude = ((uint64_t)(biased - 1) << MAN_BITS) + q;
  } else {
    magnitude = round_shift(sig, 62 - MAN_BITS + 1 - biased, sign, rm, &inexact);
  }

  if (magnitude >= INFINITY_BITS) {
    int to_infinity = rm == AMS_FPU_RNE || rm == AMS_FPU_RMM || (rm == AMS_FPU_RUP && !sign) ||
                      (rm == AMS_FPU_RDN && sign);
    *flags |= AMS_FPU_OF | AMS_FPU_NX;
    return (sign ? SIGN_BIT : 0) | (to_infinity ? INFINITY_BITS : LARGEST_FINITE);
  }
  if (inexact) {
    *flags |= AMS_FPU_NX;
    if (tiny)
      *flags |= AMS_FPU_UF;
  }
  return (sign ? SIGN_BIT : 0) | (uint32_t)magnitude;
}

/* Exact sum of two finite nonzero terms (significands up to 60 bits) in
   sig * 2^exp, with a sticky bit where the smaller term lost bits. Returns 0
   for an exact zero. */
static int add_terms(int sign1, int exp1, uint64_t sig1, int sign2, int exp2, uint64_t sig2,
                     int *sign, int *exp, uint64_t *sig) {
  int shift1 = 61 - msb_index(sig1);
  int shift2 = 61 - msb_index(sig2);
  uint64_t sum;

  sig1 <<= shift1;
  exp1 -= shift1;
  sig2 <<= shift2;
  exp2 -= shift2;

  /* larger term first */
  if (exp2 > exp1) {
    int swap_sign = sign1;
    int swap_exp = exp1;
    uint64_t swap_sig = sig1;
    sign1 = sign2;
    exp1 = exp2;
    sig1 = sig2;
    sign2 = swap_sign;
    exp2 = swap_exp;
    sig2 = swap_sig;
  }

  /* The larger term is even here, so a sticky bit left by the shift always
     leaves the difference odd and the rounding sees it. */
  sig2 = shift_right_jam(sig2, exp1 - exp2);
  if (sign1 == sign2) {
    sum = sig1 + sig2;
    *sign = sign1;
  } else if (sig1 >= sig2) {
    sum = sig1 - sig2;
    *sign = sign1;
  } else {
    sum = sig2 - sig1;
    *sign = sign2;
  }
  *exp = exp1;
  *sig = sum;
  return sum != 0;
}

static uint32_t zero_sum(int sign1, int sign2, int rm) {
  if (sign1 == sign2)
    return signed_zero(sign1);
  return signed_zero(rm == AMS_FPU_RDN);
}

static uint32_t fp_add(uint32_t a, uint32_t b, int rm, uint32_t *flags) {
  fp_value x = unpack(a);
  fp_value y = unpack(b);
  int sign;
  int exp;
  uint64_t sig;

  if (is_nan(&x) || is_nan(&y)) {
    if (is_snan(&x) || is_snan(&y))
      *flags |= AMS_FPU_NV;
    return AMS_FPU_CANONICAL_NAN;
  }
  if (x.kind == KIND_INF && y.kind == KIND_INF && x.sign != y.sign) {
    *flags |= AMS_FPU_NV;
    return AMS_FPU_CANONICAL_NAN;
  }
  if (x.kind == KIND_INF)
    return a;
  if (y.kind == KIND_INF)
    return b;
  if (x.kind == KIND_ZERO && y.kind == KIND_ZERO)
    return zero_sum(x.sign, y.sign, rm);
  if (x.kind == KIND_ZERO)
    return b;
  if (y.kind == KIND_ZERO)
    return a;

  if (!add_terms(x.sign, x.exp, x.sig, y.sign, y.exp, y.sig, &sign, &exp, &sig))
    return zero_sum(0, 1, rm);
  return round_pack(sign, exp, sig, rm, flags);
}

static uint32_t fp_mul(uint32_t a, uint32_t b, int rm, uint32_t *flags) {
  fp_value x = unpack(a);
  fp_value y = unpack(b);
  int sign = x.sign ^ y.sign;

  if ((x.kind == KIND_INF && y.kind == KIND_ZERO) || (x.kind == KIND_ZERO && y.kind == KIND_INF)) {
    *flags |= AMS_FPU_NV;
    return AMS_FPU_CANONICAL_NAN;
  }
  if (is_nan(&x) || is_nan(&y)) {
    if (is_snan(&x) || is_snan(&y))
      *flags |= AMS_FPU_NV;
    return AMS_FPU_CANONICAL_NAN;
  }
  if (x.kind == KIND_INF || y.kind == KIND_INF)
    return signed_infinity(sign);
  if (x.kind == KIND_ZERO || y.kind == KIND_ZERO)
    return signed_zero(sign);
  return round_pack(sign, x.exp + y.exp, x.sig * y.sig, rm, flags);
}

/* negate_product and negate_addend give the four fused forms */
static uint32_t fp_fma(uint32_t a, uint32_t b, uint32_t c, int negate_product, int negate_addend,
                       int rm, uint32_t *flags) {
  fp_value x = unpack(a);
  fp_value y = unpack(b);
  fp_value z = unpack(c);
  int product_sign = x.sign ^ y.sign ^ negate_product;
  int addend_sign = z.sign ^ negate_addend;
  int product_inf = x.kind == KIND_INF || y.kind == KIND_INF;
  int product_zero = x.kind == KIND_ZERO || y.kind == KIND_ZERO;
  int sign;
  int exp;
  uint64_t sig;

  /* 0 * inf is invalid even with a quiet NaN addend */
  if ((x.kind == KIND_INF && y.kind == KIND_ZERO) || (x.kind == KIND_ZERO && y.kind == KIND_INF)) {
    *flags |= AMS_FPU_NV;
    return AMS_FPU_CANONICAL_NAN;
  }
  if (is_nan(&x) || is_nan(&y) || is_nan(&z)) {
    if (is_snan(&x) || is_snan(&y) || is_snan(&z))
      *flags |= AMS_FPU_NV;
    return AMS_FPU_CANONICAL_NAN;
  }
  if (product_inf) {
    if (z.kind == KIND_INF && addend_sign != product_sign) {
      *flags |= AMS_FPU_NV;
      return AMS_FPU_CANONICAL_NAN;
    }
    return signed_infinity(product_sign);
  }
  if (z.kind == KIND_INF)
    return signed_infinity(addend_sign);
  if (product_zero) {
    if (z.kind == KIND_ZERO)
      return zero_sum(product_sign, addend_sign, rm);
    return c ^ (negate_addend ? SIGN_BIT : 0);
  }
  if (z.kind == KIND_ZERO)
    return round_pack(product_sign, x.exp + y.exp, x.sig * y.sig, rm, flags);

  if (!add_terms(product_sign, x.exp + y.exp, x.sig * y.sig, addend_sign, z.exp, z.sig, &sign, &exp,
                 &sig))
    return zero_sum(0, 1, rm);
  return round_pack(sign, exp, sig, rm, flags);
}

/* Significand with its top bit at bit 23 */
static void normalize(fp_value *value) {
  int shift = MAN_BITS - msb_index(value->sig);
  value->sig <<= shift;
  value->exp -= shift;
}

static uint32_t fp_div(uint32_t a, uint32_t b, int rm, uint32_t *flags) {
  fp_value x = unpack(a);
  fp_value y = unpack(b);
  int sign = x.sign ^ y.sign;
  uint64_t dividend;
  uint64_t quotient;

  if (is_nan(&x) || is_nan(&y)) {
    if (is_snan(&x) || is_snan(&y))
      *flags |= AMS_FPU_NV;
    return AMS_FPU_CANONICAL_NAN;
  }
  if ((x.kind == KIND_INF && y.kind == KIND_INF) || (x.kind == KIND_ZERO && y.kind == KIND_ZERO)) {
    *flags |= AMS_FPU_NV;
    return AMS_FPU_CANONICAL_NAN;
  }
  if (x.kind == KIND_INF)
    return signed_infinity(sign);
  if (y.kind == KIND_INF || x.kind == KIND_ZERO)
    return signed_zero(sign);
  if (y.kind == KIND_ZERO) {
    *flags |= AMS_FPU_DZ;
    return signed_infinity(sign);
  }

  /* quotient of at least 40 bits with a sticky bit for the remainder */
  normalize(&x);
  normalize(&y);
  dividend = x.sig << 40;
  quotient = dividend / y.sig;
  if (dividend % y.sig)
    quotient |= 1;
  return round_pack(sign, x.exp - y.exp - 40, quotient, rm, flags);
}

static uint64_t integer_sqrt(uint64_t x, uint64_t *remainder) {
  uint64_t root = 0;
  uint64_t bit = UINT64_C(1) << 62;

  while (bit > x)
    bit >>= 2;
  while (bit) {
    if (x >= root + bit) {
      x -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  *remainder = x;
  return root;
}

static uint32_t fp_sqrt(uint32_t a, int rm, uint32_t *flags) {
  fp_value x = unpack(a);
  uint64_t remainder;
  uint64_t root;

  if (is_nan(&x)) {
    if (is_snan(&x))
      *flags |= AMS_FPU_NV;
    return AMS_FPU_CANONICAL_NAN;
  }
  if (x.kind == KIND_ZERO)
    return a;
  if (x.sign) {
    *flags |= AMS_FPU_NV;
    return AMS_FPU_CANONICAL_NAN;
  }
  if (x.kind == KIND_INF)
    return a;

  /* even exponent, then a root of 31 or 32 bits */
  normalize(&x);
  if (x.exp & 1) {
    x.sig <<= 1;
    x.exp -= 1;
  }
  root = integer_sqrt(x.sig << 38, &remainder);
  if (remainder)
    root |= 1;
  return round_pack(0, (x.exp - 38) / 2, root, rm, flags);
}

static uint32_t fp_from_int(uint32_t a, int is_signed, int rm, uint32_t *flags) {
  int sign = is_signed && (a & SIGN_BIT);
  uint32_t magnitude = sign ? (uint32_t)(0u - a) : a;

  if (magnitude == 0)
    return 0;
  return round_pack(sign, 0, magnitude, rm, flags);
}

static uint32_t fp_to_int(uint32_t a, int is_signed, int rm, uint32_t *flags) {
  fp_value x = unpack(a);
  uint32_t max_positive = is_signed ? 0x7FFFFFFFu : 0xFFFFFFFFu;
  uint32_t max_negative = is_signed ? 0x80000000u : 0;
  uint64_t limit;
  uint64_t magnitude;
  int inexact = 0;

  if (is_nan(&x)) {
    *flags |= AMS_FPU_NV;
    return max_positive;
  }
  if (x.kind == KIND_INF) {
    *flags |= AMS_FPU_NV;
    return x.sign ? max_negative : max_positive;
  }
  if (x.kind == KIND_ZERO)
    return 0;

  /* 2^40 and more is out of range whatever the rounding */
  if (x.exp > 16) {
    *flags |= AMS_FPU_NV;
    return x.sign ? max_negative : max_positive;
  }
  if (x.exp >= 0)
    magnitude = x.sig << x.exp;
  else
    magnitude = round_shift(x.sig, -x.exp, x.sign, rm, &inexact);

  if (x.sign)
    limit = is_signed ? UINT64_C(0x80000000) : 0;
  else
    limit = max_positive;
  if (magnitude > limit) {
    *flags |= AMS_FPU_NV;
    return x.sign ? max_negative : max_positive;
  }
  if (inexact)
    *flags |= AMS_FPU_NX;
  return x.sign ? (uint32_t)(0u - (uint32_t)magnitude) : (uint32_t)magnitude;
}

/* Total order key of a non-NaN pattern, -0 below +0 */
static uint32_t order_key(uint32_t bits) { return (bits & SIGN_BIT) ? ~bits : bits | SIGN_BIT; }

static uint32_t fp_min_max(uint32_t a, uint32_t b, int is_max, uint32_t *flags) {
  fp_value x = unpack(a);
  fp_value y = unpack(b);

  if (is_snan(&x) || is_snan(&y))
    *flags |= AMS_FPU_NV;
  if (is_nan(&x) && is_nan(&y))
    return AMS_FPU_CANONICAL_NAN;
  if (is_nan(&x))
    return b;
  if (is_nan(&y))
    return a;
  if (is_max)
    return order_key(a) >= order_key(b) ? a : b;
  return order_key(a) <= order_key(b) ? a : b;
}

static int both_zero(uint32_t a, uint32_t b) { return ((a | b) << 1) == 0; }

static uint32_t fp_compare(int op, uint32_t a, uint32_t b, uint32_t *flags) {
  fp_value x = unpack(a);
  fp_value y = unpack(b);

  if (is_nan(&x) || is_nan(&y)) {
    if (op != AMS_FPU_EQ || is_snan(&x) || is_snan(&y))
      *flags |= AMS_FPU_NV;
    return 0;
  }
  if (op == AMS_FPU_EQ)
    return a == b || both_zero(a, b);
  if (both_zero(a, b))
    return op == AMS_FPU_LE;
  if (op == AMS_FPU_LT)
    return order_key(a) < order_key(b);
  return order_key(a) <= order_key(b);
}

static uint32_t fp_class(uint32_t a) {
  fp_value x = unpack(a);
  int negative = x.sign;

  switch (x.kind) {
    case KIND_INF:
      return negative ? 1u << 0 : 1u << 7;
    case KIND_ZERO:
      return negative ? 1u << 3 : 1u << 4;
    case KIND_SNAN:
      return 1u << 8;
    case KIND_QNAN:
      return 1u << 9;
    default:
      if (a & EXP_MASK)
        return negative ? 1u << 1 : 1u << 6;
      return negative ? 1u << 2 : 1u << 5;
  }
}

static int op_rounds(int op) {
  switch (op) {
    case AMS_FPU_ADD:
    case AMS_FPU_SUB:
    case AMS_FPU_MUL:
    case AMS_FPU_MADD:
    case AMS_FPU_MSUB:
    case AMS_FPU_NMSUB:
    case AMS_FPU_NMADD:
    case AMS_FPU_CVT_W_S:
    case AMS_FPU_CVT_WU_S:
    case AMS_FPU_CVT_S_W:
    case AMS_FPU_CVT_S_WU:
    case AMS_FPU_DIV:
    case AMS_FPU_SQRT:
      return 1;
    default:
      return 0;
  }
}

uint32_t ams_model_fpu_op(int op, int rm, uint32_t a, uint32_t b, uint32_t c, uint32_t *flags) {
  uint32_t raised = 0;
  uint32_t result;

  if (op < 0 || op >= AMS_FPU_OP_COUNT || (op_rounds(op) && (rm < 0 || rm > AMS_FPU_RMM))) {
    *flags = 0xFFFFFFFFu;
    return 0;
  }

  switch (op) {
    case AMS_FPU_ADD:
      result = fp_add(a, b, rm, &raised);
      break;
    case AMS_FPU_SUB:
      result = fp_add(a, b ^ SIGN_BIT, rm, &raised);
      break;
    case AMS_FPU_MUL:
      result = fp_mul(a, b, rm, &raised);
      break;
    case AMS_FPU_MADD:
      result = fp_fma(a, b, c, 0, 0, rm, &raised);
      break;
    case AMS_FPU_MSUB:
      result = fp_fma(a, b, c, 0, 1, rm, &raised);
      break;
    case AMS_FPU_NMSUB:
      result = fp_fma(a, b, c, 1, 0, rm, &raised);
      break;
    case AMS_FPU_NMADD:
      result = fp_fma(a, b, c, 1, 1, rm, &raised);
      break;
    case AMS_FPU_SGNJ:
      result = (a & ~SIGN_BIT) | (b & SIGN_BIT);
      break;
    case AMS_FPU_SGNJN:
      result = (a & ~SIGN_BIT) | (~b & SIGN_BIT);
      break;
    case AMS_FPU_SGNJX:
      result = a ^ (b & SIGN_BIT);
      break;
    case AMS_FPU_MIN:
      result = fp_min_max(a, b, 0, &raised);
      break;
    case AMS_FPU_MAX:
      result = fp_min_max(a, b, 1, &raised);
      break;
    case AMS_FPU_EQ:
    case AMS_FPU_LT:
    case AMS_FPU_LE:
      result = fp_compare(op, a, b, &raised);
      break;
    case AMS_FPU_CLASS:
      result = fp_class(a);
      break;
    case AMS_FPU_CVT_W_S:
      result = fp_to_int(a, 1, rm, &raised);
      break;
    case AMS_FPU_CVT_WU_S:
      result = fp_to_int(a, 0, rm, &raised);
      break;
    case AMS_FPU_CVT_S_W:
      result = fp_from_int(a, 1, rm, &raised);
      break;
    case AMS_FPU_CVT_S_WU:
      result = fp_from_int(a, 0, rm, &raised);
      break;
    case AMS_FPU_DIV:
      result = fp_div(a, b, rm, &raised);
      break;
    default:
      result = fp_sqrt(a, rm, &raised);
      break;
  }
  *flags = raised;
  return result;
}
