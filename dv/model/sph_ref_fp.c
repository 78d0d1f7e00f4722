/* Reference floating-point add and subtract */

#include <fenv.h>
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
