/* Reference floating-point arithmetic */

#include <fenv.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

#define FLAG_NV 0x10
#define FLAG_DZ 0x08
#define FLAG_OF 0x04
#define FLAG_UF 0x02
#define FLAG_NX 0x01

#define CANONICAL_NAN64 UINT64_C(0x7ff8000000000000)
#define CANONICAL_NAN32 UINT32_C(0x7fc00000)

static double bits_to_double(uint64_t bits) {
  double value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint64_t double_to_bits(double value) {
  uint64_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static float bits_to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t float_to_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static int host_flags(void) {
  int raised = fetestexcept(FE_ALL_EXCEPT);
  int flags = 0;
  if (raised & FE_INVALID) flags |= FLAG_NV;
  if (raised & FE_DIVBYZERO) flags |= FLAG_DZ;
  if (raised & FE_OVERFLOW) flags |= FLAG_OF;
  if (raised & FE_INEXACT) flags |= FLAG_NX;
  return flags;
}

static int host_round(int frm) {
  switch (frm) {
    case 1: return FE_TOWARDZERO;
    case 2: return FE_DOWNWARD;
    case 3: return FE_UPWARD;
    default: return FE_TONEAREST;
  }
}

/* FP64 */

static uint64_t add64(uint64_t a_bits, uint64_t b_bits, int frm, int *flags) {
  volatile double a = bits_to_double(a_bits);
  volatile double b = bits_to_double(b_bits);
  volatile double sum;
  volatile double a_part;
  volatile double b_part;
  volatile double error;
  uint64_t sum_bits;
  uint64_t exponent;
  int saved = fegetround();

  /* Add in the host's mode, with RMM done as RNE first */
  feclearexcept(FE_ALL_EXCEPT);
  fesetround(host_round(frm));
  sum = a + b;
  *flags = host_flags();
  fesetround(FE_TONEAREST);
  sum_bits = double_to_bits(sum);
  exponent = (sum_bits >> 52) & 0x7ff;

  /* Move an RNE tie that went toward zero one ulp away from it.
     The error term of a two-sum under RNE is exact, and a tie shows as an
     error of exactly half the gap to the next value away from zero. */
  if (frm == 4 && exponent != 0x7ff && (sum_bits << 1) != 0) {
    volatile double away = bits_to_double(sum_bits + 1);
    volatile double gap = away - sum;
    a_part = sum - b;
    b_part = sum - a_part;
    error = (a - a_part) + (b - b_part);
    if (error != 0.0 && error + error == gap) {
      sum_bits += 1;
    }
  }

  fesetround(saved);

  /* Set UF when the rounded result is tiny and inexact */
  exponent = (sum_bits >> 52) & 0x7ff;
  if (exponent == 0 && (*flags & FLAG_NX)) *flags |= FLAG_UF;

  if (exponent == 0x7ff && (sum_bits << 12) != 0) return CANONICAL_NAN64;
  return sum_bits;
}

/* FP32 */

static uint32_t add32(uint32_t a_bits, uint32_t b_bits, int frm, int *flags) {
  volatile float a = bits_to_float(a_bits);
  volatile float b = bits_to_float(b_bits);
  volatile float sum;
  volatile float a_part;
  volatile float b_part;
  volatile float error;
  uint32_t sum_bits;
  uint32_t exponent;
  int saved = fegetround();

  /* Add in the host's mode, with RMM done as RNE first */
  feclearexcept(FE_ALL_EXCEPT);
  fesetround(host_round(frm));
  sum = a + b;
  *flags = host_flags();
  fesetround(FE_TONEAREST);
  sum_bits = float_to_bits(sum);
  exponent = (sum_bits >> 23) & 0xff;

  /* Move an RNE tie that went toward zero one ulp away from it */
  if (frm == 4 && exponent != 0xff && (sum_bits << 1) != 0) {
    volatile float away = bits_to_float(sum_bits + 1);
    volatile float gap = away - sum;
    a_part = sum - b;
    b_part = sum - a_part;
    error = (a - a_part) + (b - b_part);
    if (error != 0.0f && error + error == gap) {
      sum_bits += 1;
    }
  }

  fesetround(saved);

  /* Set UF when the rounded result is tiny and inexact */
  exponent = (sum_bits >> 23) & 0xff;
  if (exponent == 0 && (*flags & FLAG_NX)) *flags |= FLAG_UF;

  if (exponent == 0xff && (sum_bits << 9) != 0) return CANONICAL_NAN32;
  return sum_bits;
}

/* Entry point for the SystemVerilog model.
   Subtraction flips the sign of b, which IEEE 754 defines as exact even for
   NaNs, so an sNaN still raises NV. An FP32 operand is the low word. */
#ifdef __cplusplus
extern "C"
#endif
unsigned long long sph_ref_fp_addsub(unsigned long long a, unsigned long long b,
                                     int subtract, int sew64, int frm,
                                     int *flags) {
  if (sew64) {
    uint64_t b_bits = (uint64_t)b;
    if (subtract) b_bits ^= UINT64_C(1) << 63;
    return add64((uint64_t)a, b_bits, frm, flags);
  } else {
    uint32_t b_bits = (uint32_t)b;
    if (subtract) b_bits ^= UINT32_C(1) << 31;
    return add32((uint32_t)a, b_bits, frm, flags);
  }
}

/* Operands split as (-1)^sign x mant x 2^exp */

typedef struct {
  int sign;
  uint64_t mant;
  int exp;
} fp_parts;

static fp_parts split_bits(uint64_t bits, int sew64) {
  fp_parts parts;
  if (sew64) {
    uint64_t exponent = (bits >> 52) & 0x7ff;
    parts.sign = (int)(bits >> 63);
    parts.mant = bits & ((UINT64_C(1) << 52) - 1);
    if (exponent != 0) parts.mant |= UINT64_C(1) << 52;
    parts.exp = (exponent == 0 ? 1 : (int)exponent) - 1075;
  } else {
    uint32_t exponent = (uint32_t)(bits >> 23) & 0xff;
    parts.sign = (int)((bits >> 31) & 1);
    parts.mant = bits & ((UINT64_C(1) << 23) - 1);
    if (exponent != 0) parts.mant |= UINT64_C(1) << 23;
    parts.exp = (exponent == 0 ? 1 : (int)exponent) - 150;
  }
  return parts;
}

static int is_nan(uint64_t bits, int sew64) {
  if (sew64) return ((bits >> 52) & 0x7ff) == 0x7ff && (bits << 12) != 0;
  return ((bits >> 23) & 0xff) == 0xff && (bits & 0x7fffff) != 0;
}

static int is_snan(uint64_t bits, int sew64) {
  if (sew64) return is_nan(bits, 1) && !((bits >> 51) & 1);
  return is_nan(bits, 0) && !((bits >> 22) & 1);
}

static int is_inf(uint64_t bits, int sew64) {
  if (sew64) return (bits & ~(UINT64_C(1) << 63)) == UINT64_C(0x7ff0000000000000);
  return (bits & 0x7fffffff) == 0x7f800000;
}

static int is_zero(uint64_t bits, int sew64) {
  if (sew64) return (bits << 1) == 0;
  return (bits & 0x7fffffff) == 0;
}

/* Exact fixed-point sums, wide enough for any FP64 product plus addend */

#define BIG_WORDS 150
#define BIG_BIAS 2300

static void big_add(uint32_t *acc, uint64_t low, uint64_t high, int sign, int exp) {
  uint32_t term[BIG_WORDS];
  uint32_t limbs[5];
  int position = exp + BIG_BIAS;
  int word = position / 32;
  int shift = position % 32;
  uint64_t carry = 0;
  int i;

  memset(term, 0, sizeof term);
  limbs[0] = (uint32_t)low;
  limbs[1] = (uint32_t)(low >> 32);
  limbs[2] = (uint32_t)high;
  limbs[3] = (uint32_t)(high >> 32);
  limbs[4] = 0;
  for (i = 0; i < 5 && word + i < BIG_WORDS; i++) {
    uint32_t below = (i > 0 && shift != 0) ? limbs[i - 1] >> (32 - shift) : 0;
    term[word + i] = (limbs[i] << shift) | below;
  }

  /* Subtract as the sum with the two's complement */
  for (i = 0; i < BIG_WORDS; i++) {
    uint64_t value = sign ? (uint64_t)(uint32_t)~term[i] : term[i];
    if (sign && i == 0) carry += 1;
    carry += (uint64_t)acc[i] + value;
    acc[i] = (uint32_t)carry;
    carry >>= 32;
  }
}

static void mul_wide(uint64_t a, uint64_t b, uint64_t *low, uint64_t *high) {
  uint64_t a0 = a & 0xffffffff, a1 = a >> 32;
  uint64_t b0 = b & 0xffffffff, b1 = b >> 32;
  uint64_t p00 = a0 * b0, p01 = a0 * b1, p10 = a1 * b0, p11 = a1 * b1;
  uint64_t middle = (p00 >> 32) + (p01 & 0xffffffff) + (p10 & 0xffffffff);
  *low = (p00 & 0xffffffff) | (middle << 32);
  *high = p11 + (p01 >> 32) + (p10 >> 32) + (middle >> 32);
}

/* Whether a * b + c lies exactly halfway between toward and the next value
   away from zero. */
static int is_tie(uint64_t a, uint64_t b, uint64_t c, int product_sign,
                  uint64_t toward, int sew64) {
  uint32_t acc[BIG_WORDS];
  fp_parts pa = split_bits(a, sew64);
  fp_parts pb = split_bits(b, sew64);
  fp_parts pc = split_bits(c, sew64);
  fp_parts pt = split_bits(toward, sew64);
  uint64_t low, high;
  int i;

  memset(acc, 0, sizeof acc);
  mul_wide(pa.mant, pb.mant, &low, &high);
  big_add(acc, low, high, product_sign, pa.exp + pb.exp);
  big_add(acc, pc.mant, 0, pc.sign, pc.exp);
  big_add(acc, 2 * pt.mant + 1, 0, !pt.sign, pt.exp - 1);
  for (i = 0; i < BIG_WORDS; i++)
    if (acc[i] != 0) return 0;
  return 1;
}

static int host_flags_all(void) {
  int flags = host_flags();
  if (fetestexcept(FE_UNDERFLOW)) flags |= FLAG_UF;
  return flags;
}

/* One rounding of a * b + c in the host's mode. The host detects tininess
   after rounding, as RISC-V does. */
static uint64_t host_fma(uint64_t a, uint64_t b, uint64_t c, int with_addend,
                         int sew64, int host_mode, int *flags) {
  uint64_t bits;
  int saved = fegetround();
  feclearexcept(FE_ALL_EXCEPT);
  fesetround(host_mode);
  if (sew64) {
    volatile double x = bits_to_double(a);
    volatile double y = bits_to_double(b);
    volatile double z = bits_to_double(c);
    volatile double r = with_addend ? fma(x, y, z) : x * y;
    bits = double_to_bits(r);
  } else {
    volatile float x = bits_to_float((uint32_t)a);
    volatile float y = bits_to_float((uint32_t)b);
    volatile float z = bits_to_float((uint32_t)c);
    volatile float r = with_addend ? fmaf(x, y, z) : x * y;
    bits = float_to_bits(r);
  }
  *flags = host_flags_all();
  fesetround(saved);
  feclearexcept(FE_ALL_EXCEPT);
  return bits;
}

static uint64_t fused(uint64_t a, uint64_t b, uint64_t c, int with_addend,
                      int sew64, int frm, int *flags) {
  uint64_t canonical = sew64 ? CANONICAL_NAN64 : CANONICAL_NAN32;
  uint64_t sign_bit = sew64 ? UINT64_C(1) << 63 : UINT64_C(1) << 31;
  int product_sign = (int)(((a ^ b) & sign_bit) != 0);
  int invalid_product = (is_inf(a, sew64) && is_zero(b, sew64)) ||
                        (is_zero(a, sew64) && is_inf(b, sew64));
  uint64_t result, toward;
  int toward_flags;

  /* Take NaN operands here, so inf x 0 + qNaN raises NV whatever the host does */
  if (is_nan(a, sew64) || is_nan(b, sew64) || (with_addend && is_nan(c, sew64))) {
    int signaling = is_snan(a, sew64) || is_snan(b, sew64) ||
                    (with_addend && is_snan(c, sew64));
    *flags = (signaling || invalid_product) ? FLAG_NV : 0;
    return canonical;
  }
  if (invalid_product) {
    *flags = FLAG_NV;
    return canonical;
  }

  result = host_fma(a, b, c, with_addend, sew64, host_round(frm), flags);
  if (is_nan(result, sew64)) return canonical;

  /* Round a tie away from zero where RNE took it toward zero */
  if (frm == 4 && (*flags & FLAG_NX) && !is_inf(result, sew64)) {
    toward = host_fma(a, b, c, with_addend, sew64, FE_TOWARDZERO, &toward_flags);
    if (toward == result &&
        is_tie(a, b, with_addend ? c : 0, product_sign, toward, sew64))
      result += 1;
  }
  return result;
}

/* Multiply and fused multiply-add. The negations are sign flips, exact even
   for NaNs, so a signaling NaN still raises NV. */
#ifdef __cplusplus
extern "C"
#endif
unsigned long long sph_ref_fp_fma(unsigned long long a, unsigned long long b,
                                  unsigned long long c, int negate_product,
                                  int negate_addend, int with_addend,
                                  int sew64, int frm, int *flags) {
  uint64_t sign_bit = sew64 ? UINT64_C(1) << 63 : UINT64_C(1) << 31;
  uint64_t width_mask = sew64 ? ~UINT64_C(0) : UINT64_C(0xffffffff);
  uint64_t x = a & width_mask;
  uint64_t z = c & width_mask;
  if (negate_product) x ^= sign_bit;
  if (negate_addend) z ^= sign_bit;
  return fused(x, b & width_mask, z, with_addend, sew64, frm, flags);
}

/* FP to integer of the same width, saturating with NV */
#ifdef __cplusplus
extern "C"
#endif
unsigned long long sph_ref_fp_to_int(unsigned long long a, int sew64,
                                     int is_signed, int frm, int *flags) {
  int bits = sew64 ? 64 : 32;
  double value = sew64 ? bits_to_double((uint64_t)a)
                       : (double)bits_to_float((uint32_t)a);
  double high = is_signed ? ldexp(1.0, bits - 1) : ldexp(1.0, bits);
  double low = is_signed ? -ldexp(1.0, bits - 1) : 0.0;
  uint64_t max = is_signed ? (~UINT64_C(0) >> (65 - bits))
                           : (~UINT64_C(0) >> (64 - bits));
  uint64_t min = is_signed ? ((uint64_t)1 << (bits - 1)) : 0;
  uint64_t width_mask = sew64 ? ~UINT64_C(0) : UINT64_C(0xffffffff);
  double rounded;
  int saved = fegetround();

  *flags = 0;
  if (is_nan((uint64_t)a, sew64)) {
    *flags = FLAG_NV;
    return max;
  }

  /* Round to an integral value */
  switch (frm) {
    case 1: rounded = trunc(value); break;
    case 2: rounded = floor(value); break;
    case 3: rounded = ceil(value); break;
    case 4: rounded = round(value); break;
    default:
      fesetround(FE_TONEAREST);
      rounded = nearbyint(value);
      fesetround(saved);
      break;
  }

  /* Saturate out of range, where NX is never raised */
  if (rounded >= high) {
    *flags = FLAG_NV;
    return max;
  }
  if (rounded < low || (!is_signed && rounded <= -1.0)) {
    *flags = FLAG_NV;
    return min;
  }
  if (rounded != value) *flags = FLAG_NX;
  if (is_signed) return (uint64_t)(int64_t)rounded & width_mask;
  return (uint64_t)rounded & width_mask;
}

/* Integer of the same width to FP */
#ifdef __cplusplus
extern "C"
#endif
unsigned long long sph_ref_fp_from_int(unsigned long long a, int sew64,
                                       int is_signed, int frm, int *flags) {
  int negative;
  uint64_t magnitude;
  uint64_t result;
  int saved = fegetround();

  if (sew64) {
    negative = is_signed && (int64_t)a < 0;
    magnitude = negative ? (uint64_t)0 - (uint64_t)a : (uint64_t)a;
  } else {
    negative = is_signed && (int32_t)(uint32_t)a < 0;
    magnitude = negative ? (uint64_t)(0u - (uint32_t)a) : (uint64_t)(uint32_t)a;
  }

  /* Convert in the host's mode */
  feclearexcept(FE_ALL_EXCEPT);
  fesetround(host_round(frm));
  if (sew64) {
    volatile double r = is_signed ? (double)(int64_t)a : (double)(uint64_t)a;
    result = double_to_bits(r);
  } else {
    volatile float r = is_signed ? (float)(int32_t)(uint32_t)a : (float)(uint32_t)a;
    result = float_to_bits(r);
  }
  *flags = host_flags();
  fesetround(saved);
  feclearexcept(FE_ALL_EXCEPT);

  /* Round a tie away from zero from the dropped bits */
  if (frm == 4 && (*flags & FLAG_NX)) {
    int precision = sew64 ? 53 : 24;
    int length = 64;
    int dropped;
    uint64_t kept;
    uint64_t rest;
    double away;
    while (!((magnitude >> (length - 1)) & 1)) length--;
    dropped = length - precision;
    kept = magnitude >> dropped;
    rest = magnitude & ((UINT64_C(1) << dropped) - 1);
    if (rest == UINT64_C(1) << (dropped - 1)) {
      away = ldexp((double)(kept + 1), dropped);
      if (negative) away = -away;
      result = sew64 ? double_to_bits(away) : float_to_bits((float)away);
    }
  }
  return result;
}
