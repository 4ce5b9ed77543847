#include <math.h>
#include <stdint.h>
#include <string.h>

#define CANON_NAN 0x7FC00000u

/* The simulator may build this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

static float to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value) {
  uint32_t bits;
  if (isnan(value)) {
    return CANON_NAN;
  }
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

uint32_t fp32_model_add(uint32_t a, uint32_t b) {
  volatile float x = to_float(a);
  volatile float y = to_float(b);
  return to_bits(x + y);
}

uint32_t fp32_model_mul(uint32_t a, uint32_t b) {
  volatile float x = to_float(a);
  volatile float y = to_float(b);
  return to_bits(x * y);
}

/* Written from the rules, not from the hardware: NaN wins, -0 < +0. */
uint32_t fp32_model_minmax(uint32_t a, uint32_t b, int take_max) {
  float x = to_float(a);
  float y = to_float(b);
  if (isnan(x) || isnan(y)) {
    return CANON_NAN;
  }
  if (x == 0.0f && y == 0.0f) {
    int a_negative = (a >> 31) != 0;
    int b_negative = (b >> 31) != 0;
    if (take_max) {
      return (a_negative && b_negative) ? a : 0x00000000u;
    }
    return (a_negative || b_negative) ? 0x80000000u : a;
  }
  if (take_max) {
    return x > y ? a : b;
  }
  return x < y ? a : b;
}

/* Rounding class of the exact result: bit 0 inexact, bit 1 a tie, bit 2 unknown. */
static int round_class(double exact, float rounded) {
  if (isnan(exact) || isinf(exact) || isinf(rounded)) {
    return 0;
  }
  if ((double)rounded == exact) {
    return 0;
  }
  float other = nextafterf(rounded, exact > (double)rounded ? INFINITY : -INFINITY);
  if (fabs(exact - (double)rounded) == fabs((double)other - exact)) {
    return 3;
  }
  return 1;
}

int fp32_model_add_class(uint32_t a, uint32_t b) {
  int exp_a = (int)((a >> 23) & 0xFF);
  int exp_b = (int)((b >> 23) & 0xFF);
  int diff = exp_a > exp_b ? exp_a - exp_b : exp_b - exp_a;
  if (diff > 28) {
    return 4;
  }
  double exact = (double)to_float(a) + (double)to_float(b);
  return round_class(exact, to_float(fp32_model_add(a, b)));
}

int fp32_model_mul_class(uint32_t a, uint32_t b) {
  double exact = (double)to_float(a) * (double)to_float(b);
  return round_class(exact, to_float(fp32_model_mul(a, b)));
}

#ifdef __cplusplus
}
#endif
