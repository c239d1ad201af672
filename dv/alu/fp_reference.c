/* Floating-point reference for the atomic ALU test */

#include <fenv.h>
#include <float.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* The binary32 reference relies on the host's own float addition. Excess
 * precision (x87) would round twice, so refuse to build where it is used. */
#if !defined(FLT_EVAL_METHOD) || FLT_EVAL_METHOD != 0
#error "float arithmetic must evaluate in its own precision (use -msse2 -mfpmath=sse)"
#endif

static const uint32_t CanonicalNan32 = 0x7FC00000u;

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

/* Check that the host rounds to nearest and keeps subnormals; 0 when it does */
int fp_reference_selftest(void) {
  volatile float tiny = FLT_MIN;
  volatile float half_tiny = tiny * 0.5f;
  volatile float one = 1.0f;
  volatile float tie = 0x1p-24f;
  if (fegetround() != FE_TONEAREST) return 1;
  if (half_tiny == 0.0f) return 2;
  if (float_to_bits(half_tiny + half_tiny) != float_to_bits(FLT_MIN)) return 3;
  if (one + tie != 1.0f) return 4;
  if (one + 3.0f * tie != 1.0f + 0x1p-22f) return 5;
  return 0;
}

unsigned int fp_reference_add32(unsigned int old_bits, unsigned int operand_bits) {
  volatile float a = bits_to_float(old_bits);
  volatile float b = bits_to_float(operand_bits);
  volatile float sum = a + b;
  if (isnan(sum)) return CanonicalNan32;
  return float_to_bits(sum);
}

/* IEEE 754-2019 minimumNumber and maximumNumber */
unsigned int fp_reference_minmax32(unsigned int old_bits, unsigned int operand_bits,
                                   int maximum) {
  float a = bits_to_float(old_bits);
  float b = bits_to_float(operand_bits);
  if (isnan(a) && isnan(b)) return CanonicalNan32;
  if (isnan(a)) return operand_bits;
  if (isnan(b)) return old_bits;
  if (a == b) {
    if (a == 0.0f && signbit(a) != signbit(b)) {
      int pick_old = maximum ? !signbit(a) : !!signbit(a);
      return pick_old ? old_bits : operand_bits;
    }
    return old_bits;
  }
  if (maximum) return (a > b) ? old_bits : operand_bits;
  return (a < b) ? old_bits : operand_bits;
}

/* Exact value of a small binary format, or NaN */
static double decode_small(uint32_t bits, int exp_bits, int frac_bits) {
  uint32_t frac = bits & ((1u << frac_bits) - 1u);
  uint32_t exp_field = (bits >> frac_bits) & ((1u << exp_bits) - 1u);
  int negative = (bits >> (exp_bits + frac_bits)) & 1u;
  int bias = (1 << (exp_bits - 1)) - 1;
  double magnitude;
  if (exp_field == (1u << exp_bits) - 1u) {
    magnitude = frac ? NAN : INFINITY;
  } else if (exp_field == 0) {
    magnitude = ldexp((double)frac, 1 - bias - frac_bits);
  } else {
    magnitude = ldexp((double)(frac | (1u << frac_bits)), (int)exp_field - bias - frac_bits);
  }
  return negative ? -magnitude : magnitude;
}

/* Round a double to a small binary format, nearest even, with subnormals */
static uint32_t encode_small(double value, int exp_bits, int frac_bits) {
  uint32_t exp_all = (1u << exp_bits) - 1u;
  uint32_t sign = signbit(value) ? 1u << (exp_bits + frac_bits) : 0u;
  int bias = (1 << (exp_bits - 1)) - 1;
  int min_exp = 1 - bias;
  double magnitude = fabs(value);
  int binade;
  int quantum;
  double scaled;
  uint64_t count;
  int exp_field;

  if (isnan(value)) return (exp_all << frac_bits) | (1u << (frac_bits - 1));
  if (isinf(value)) return sign | (exp_all << frac_bits);
  if (magnitude == 0.0) return sign;

  /* magnitude = 1.f * 2^(binade); the last kept bit weighs 2^quantum */
  frexp(magnitude, &binade);
  binade -= 1;
  quantum = (binade > min_exp ? binade : min_exp) - frac_bits;
  scaled = ldexp(magnitude, -quantum);
  count = (uint64_t)rint(scaled);
  if (count >> (frac_bits + 1)) {
    count >>= 1;
    quantum += 1;
  }
  if (count < (1u << frac_bits)) return sign | (uint32_t)count;
  exp_field = quantum + frac_bits + bias;
  if (exp_field >= (int)exp_all) return sign | (exp_all << frac_bits);
  return sign | ((uint32_t)exp_field << frac_bits) | (uint32_t)(count - (1u << frac_bits));
}

/* One 16-bit add. Every binary16 sum is exact in double (its values span
 * 2^-24 to 2^16), so one rounding follows. A bfloat16 sum can be inexact in
 * double only when the exponents differ by more than 45; the smaller operand
 * is then below a quarter of the larger one's last place (and of the place
 * below it when the larger is a power of two), so the correctly rounded sum
 * is the larger operand itself. Knuth's two-sum detects that case exactly. */
static uint32_t add_small(uint32_t old_bits, uint32_t operand_bits, int exp_bits, int frac_bits) {
  volatile double a = decode_small(old_bits, exp_bits, frac_bits);
  volatile double b = decode_small(operand_bits, exp_bits, frac_bits);
  volatile double sum = a + b;
  volatile double b_virtual;
  volatile double a_virtual;
  double error;
  if (isnan(sum) || isinf(sum)) return encode_small(sum, exp_bits, frac_bits);
  b_virtual = sum - a;
  a_virtual = sum - b_virtual;
  error = (a - a_virtual) + (b - b_virtual);
  if (error != 0.0) return fabs(a) > fabs(b) ? old_bits : operand_bits;
  return encode_small(sum, exp_bits, frac_bits);
}

/* Two independent adds on bits 15:0 and 31:16; bfloat16 when nonzero */
unsigned int fp_reference_add16x2(unsigned int old_bits, unsigned int operand_bits, int bfloat) {
  int exp_bits = bfloat ? 8 : 5;
  int frac_bits = bfloat ? 7 : 10;
  uint32_t lower = add_small(old_bits & 0xFFFFu, operand_bits & 0xFFFFu, exp_bits, frac_bits);
  uint32_t upper = add_small(old_bits >> 16, operand_bits >> 16, exp_bits, frac_bits);
  return (upper << 16) | lower;
}

#ifdef __cplusplus
}
#endif
