/* Floating-point reference for the target testbench */

#include <math.h>
#include <stdint.h>
#include <string.h>

/* Function codes, as in the package's amo_e */
enum { AMO_FADD = 0xa, AMO_FMIN = 0xb, AMO_FMAX = 0xc, AMO_HADD2 = 0xd, AMO_BADD2 = 0xe };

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

/* Decode a narrow format (exponent width e, fraction width m) exactly into a double */
static double narrow_to_double(uint32_t bits, int e, int m) {
  int sign = (bits >> (e + m)) & 1;
  int exponent = (bits >> m) & ((1 << e) - 1);
  uint32_t fraction = bits & ((1u << m) - 1);
  int bias = (1 << (e - 1)) - 1;
  double value;
  if (exponent == (1 << e) - 1) {
    value = fraction ? NAN : INFINITY;
  } else if (exponent == 0) {
    value = ldexp((double)fraction, 1 - bias - m);
  } else {
    value = ldexp((double)(fraction | (1u << m)), exponent - bias - m);
  }
  return sign ? -value : value;
}

static int narrow_is_nan(uint32_t bits, int e, int m) {
  return ((bits >> m) & ((1u << e) - 1)) == (1u << e) - 1 && (bits & ((1u << m) - 1)) != 0;
}

/* Round an exactly known double to the narrow format, nearest even */
static uint32_t double_to_narrow(double value, int e, int m) {
  int bias = (1 << (e - 1)) - 1;
  int min_exponent = 1 - bias;
  uint32_t sign = signbit(value) ? 1u : 0u;
  uint32_t inf = ((1u << e) - 1) << m;
  double magnitude = fabs(value);
  int exponent;
  int quantum;
  double scaled;
  if (magnitude == 0.0) {
    return sign << (e + m);
  }
  if (isinf(magnitude)) {
    return (sign << (e + m)) | inf;
  }
  frexp(magnitude, &exponent);
  exponent -= 1;
  if (exponent < min_exponent) {
    exponent = min_exponent;
  }
  quantum = exponent - m;
  scaled = rint(ldexp(magnitude, -quantum));
  magnitude = ldexp(scaled, quantum);
  if (magnitude == 0.0) {
    return sign << (e + m);
  }
  frexp(magnitude, &exponent);
  exponent -= 1;
  if (exponent > bias) {
    return (sign << (e + m)) | inf;
  }
  if (exponent < min_exponent) {
    return (sign << (e + m)) | (uint32_t)ldexp(magnitude, -(min_exponent - m));
  }
  return (sign << (e + m)) | ((uint32_t)(exponent + bias) << m) |
         ((uint32_t)ldexp(magnitude, -(exponent - m)) & ((1u << m) - 1));
}

/* One narrow add; a double sum that is not exact means the smaller operand is far below half
   an ulp of the larger, so the correctly rounded result is the larger operand */
static uint32_t narrow_add(uint32_t a, uint32_t b, int e, int m, uint32_t canonical_nan) {
  double x = narrow_to_double(a, e, m);
  double y = narrow_to_double(b, e, m);
  double sum = x + y;
  double back = sum - x;
  double error = (x - (sum - back)) + (y - back);
  if (narrow_is_nan(a, e, m) || narrow_is_nan(b, e, m) || isnan(sum)) {
    return canonical_nan;
  }
  if (error != 0.0) {
    return fabs(x) > fabs(y) ? a : b;
  }
  return double_to_narrow(sum, e, m);
}

static uint32_t float_min_max(uint32_t a, uint32_t b, int maximum) {
  float x = bits_to_float(a);
  float y = bits_to_float(b);
  if (isnan(x) && isnan(y)) {
    return 0x7fc00000u;
  }
  if (isnan(x)) {
    return b;
  }
  if (isnan(y)) {
    return a;
  }
  if (x == 0.0f && y == 0.0f) {
    int a_negative = (a >> 31) & 1;
    int b_negative = (b >> 31) & 1;
    if (maximum) {
      return (a_negative && b_negative) ? a : (a_negative ? b : a);
    }
    return a_negative ? a : b;
  }
  if (maximum) {
    return x > y ? a : b;
  }
  return x < y ? a : b;
}

#ifdef __cplusplus
extern "C"
#endif
uint32_t imd_target_fp_ref(uint32_t amo, uint32_t old_value, uint32_t operand) {
  switch (amo) {
    case AMO_FADD: {
      float sum = bits_to_float(old_value) + bits_to_float(operand);
      return isnan(sum) ? 0x7fc00000u : float_to_bits(sum);
    }
    case AMO_FMIN:
      return float_min_max(old_value, operand, 0);
    case AMO_FMAX:
      return float_min_max(old_value, operand, 1);
    case AMO_HADD2:
      return narrow_add(old_value & 0xffff, operand & 0xffff, 5, 10, 0x7e00) |
             (narrow_add(old_value >> 16, operand >> 16, 5, 10, 0x7e00) << 16);
    case AMO_BADD2:
      return narrow_add(old_value & 0xffff, operand & 0xffff, 8, 7, 0x7fc0) |
             (narrow_add(old_value >> 16, operand >> 16, 8, 7, 0x7fc0) << 16);
    default:
      return old_value;
  }
}
