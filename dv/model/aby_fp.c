/* Binary32 arithmetic with RISC-V NaN, flag and rounding-mode rules */
#include <fenv.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "aby_model.h"

#define CANON_NAN 0x7FC00000u
#define SIGN_BIT 0x80000000u

enum { RM_RNE = 0, RM_RTZ = 1, RM_RDN = 2, RM_RUP = 3, RM_RMM = 4 };

static int f_is_nan(uint32_t a) { return ((a >> 23) & 0xFF) == 0xFF && (a & 0x7FFFFF) != 0; }
static int f_is_snan(uint32_t a) { return f_is_nan(a) && !(a & 0x400000); }
static int f_is_inf(uint32_t a) { return (a & 0x7FFFFFFF) == 0x7F800000; }
static int f_is_zero(uint32_t a) { return (a & 0x7FFFFFFF) == 0; }

static double f_to_d(uint32_t a) {
  float f;
  memcpy(&f, &a, 4);
  return (double)f;
}

static uint64_t d_bits(double d) {
  uint64_t u;
  memcpy(&u, &d, 8);
  return u;
}

static double d_from_bits(uint64_t u) {
  double d;
  memcpy(&d, &u, 8);
  return d;
}

/* Round a double that is exact or rounded to odd into binary32 */
static uint32_t round_to_f32(double v, int rm, int *flags) {
  uint64_t bits = d_bits(v);
  uint32_t sign = (uint32_t)(bits >> 63) << 31;
  int exp = (int)((bits >> 52) & 0x7FF);
  uint64_t sig = bits & 0xFFFFFFFFFFFFFull;
  int negative = sign != 0;

  if (exp == 0x7FF) return sign | 0x7F800000u;
  if (exp == 0 && sig == 0) return sign;
  if (exp == 0) {
    /* double subnormals are far below binary32 range */
    *flags |= FF_UF | FF_NX;
    if ((rm == RM_RUP && !negative) || (rm == RM_RDN && negative)) return sign | 1u;
    return sign;
  }
  sig |= 1ull << 52;
  int e = exp - 1023;

  /* round at a given quantum exponent, returning the integer multiple */
  int results_inexact[2];
  uint64_t rounded[2];
  for (int pass = 0; pass < 2; pass++) {
    int q_exp = (pass == 0 ? (e < -126 ? -126 : e) : e) - 23;
    int drop = q_exp - (e - 52);
    uint64_t n;
    int half;
    int sticky;
    if (drop <= 0) {
      n = sig << (-drop);
      half = 0;
      sticky = 0;
    } else if (drop > 60) {
      n = 0;
      half = 0;
      sticky = 1;
    } else {
      n = sig >> drop;
      half = (int)((sig >> (drop - 1)) & 1);
      sticky = (sig & ((1ull << (drop - 1)) - 1)) != 0;
    }
    int inexact = half || sticky;
    int up = 0;
    switch (rm) {
      case RM_RNE: up = half && (sticky || (n & 1)); break;
      case RM_RTZ: up = 0; break;
      case RM_RDN: up = negative && inexact; break;
      case RM_RUP: up = !negative && inexact; break;
      default: up = half; break;
    }
    rounded[pass] = n + (uint64_t)up;
    results_inexact[pass] = inexact;
  }

  /* tininess after rounding, with an unbounded exponent */
  int tiny = 0;
  if (e < -126) {
    uint64_t n = rounded[1];
    int ee = e;
    if (n >= (1ull << 24)) ee++;
    tiny = ee < -126;
  }

  uint64_t n = rounded[0];
  int q_exp = (e < -126 ? -126 : e) - 23;
  if (results_inexact[0]) {
    *flags |= FF_NX;
    if (tiny) *flags |= FF_UF;
  }
  /* normalize n * 2^q_exp into binary32 fields */
  if (n == 0) return sign;
  while (n >= (1ull << 24)) {
    n >>= 1;
    q_exp++;
  }
  int biased;
  uint32_t mant;
  if (n < (1ull << 23)) {
    biased = 0;
    mant = (uint32_t)n;
  } else {
    biased = q_exp + 23 + 127;
    mant = (uint32_t)(n & 0x7FFFFF);
  }
  if (biased >= 255) {
    *flags |= FF_OF | FF_NX;
    int to_inf = rm == RM_RNE || rm == RM_RMM || (rm == RM_RUP && !negative) ||
                 (rm == RM_RDN && negative);
    return sign | (to_inf ? 0x7F800000u : 0x7F7FFFFFu);
  }
  return sign | ((uint32_t)biased << 23) | mant;
}

/* Double operations rounded toward zero, then jammed to odd */
static double odd_add(double x, double y) {
  volatile double a = x;
  volatile double b = y;
  int saved = fegetround();
  fesetround(FE_TOWARDZERO);
  feclearexcept(FE_ALL_EXCEPT);
  volatile double r = a + b;
  int inexact = fetestexcept(FE_INEXACT);
  fesetround(saved);
  if (inexact) r = d_from_bits(d_bits(r) | 1);
  return r;
}

static double odd_div(double x, double y) {
  volatile double a = x;
  volatile double b = y;
  int saved = fegetround();
  fesetround(FE_TOWARDZERO);
  feclearexcept(FE_ALL_EXCEPT);
  volatile double r = a / b;
  int inexact = fetestexcept(FE_INEXACT);
  fesetround(saved);
  if (inexact) r = d_from_bits(d_bits(r) | 1);
  return r;
}

static double odd_sqrt(double x) {
  volatile double a = x;
  int saved = fegetround();
  fesetround(FE_TOWARDZERO);
  feclearexcept(FE_ALL_EXCEPT);
  volatile double r = sqrt(a);
  int inexact = fetestexcept(FE_INEXACT);
  fesetround(saved);
  if (inexact) r = d_from_bits(d_bits(r) | 1);
  return r;
}

static uint32_t nan_result(int any_snan, int *flags) {
  if (any_snan) *flags |= FF_NV;
  return CANON_NAN;
}

/* Sum of two values whose exact sum may be zero */
static uint32_t sum_result(double x, double y, int x_neg_zero_sign, int y_neg_zero_sign,
                           int rm, int *flags) {
  double r = odd_add(x, y);
  if (r == 0.0) {
    if (x == 0.0 && y == 0.0 && x_neg_zero_sign == y_neg_zero_sign)
      return x_neg_zero_sign ? SIGN_BIT : 0;
    return rm == RM_RDN ? SIGN_BIT : 0;
  }
  return round_to_f32(r, rm, flags);
}

uint32_t aby_f_add(uint32_t a, uint32_t b, int rm, int *flags) {
  if (f_is_nan(a) || f_is_nan(b)) return nan_result(f_is_snan(a) || f_is_snan(b), flags);
  if (f_is_inf(a) && f_is_inf(b) && ((a ^ b) & SIGN_BIT)) {
    *flags |= FF_NV;
    return CANON_NAN;
  }
  if (f_is_inf(a)) return a;
  if (f_is_inf(b)) return b;
  return sum_result(f_to_d(a), f_to_d(b), (a >> 31) & 1, (b >> 31) & 1, rm, flags);
}

uint32_t aby_f_sub(uint32_t a, uint32_t b, int rm, int *flags) {
  if (f_is_nan(a) || f_is_nan(b)) return nan_result(f_is_snan(a) || f_is_snan(b), flags);
  return aby_f_add(a, b ^ SIGN_BIT, rm, flags);
}

uint32_t aby_f_mul(uint32_t a, uint32_t b, int rm, int *flags) {
  if (f_is_nan(a) || f_is_nan(b)) return nan_result(f_is_snan(a) || f_is_snan(b), flags);
  uint32_t sign = (a ^ b) & SIGN_BIT;
  if ((f_is_inf(a) && f_is_zero(b)) || (f_is_zero(a) && f_is_inf(b))) {
    *flags |= FF_NV;
    return CANON_NAN;
  }
  if (f_is_inf(a) || f_is_inf(b)) return sign | 0x7F800000u;
  if (f_is_zero(a) || f_is_zero(b)) return sign;
  return round_to_f32(f_to_d(a) * f_to_d(b), rm, flags);
}

uint32_t aby_f_div(uint32_t a, uint32_t b, int rm, int *flags) {
  if (f_is_nan(a) || f_is_nan(b)) return nan_result(f_is_snan(a) || f_is_snan(b), flags);
  uint32_t sign = (a ^ b) & SIGN_BIT;
  if ((f_is_inf(a) && f_is_inf(b)) || (f_is_zero(a) && f_is_zero(b))) {
    *flags |= FF_NV;
    return CANON_NAN;
  }
  if (f_is_inf(a)) return sign | 0x7F800000u;
  if (f_is_inf(b)) return sign;
  if (f_is_zero(b)) {
    *flags |= FF_DZ;
    return sign | 0x7F800000u;
  }
  if (f_is_zero(a)) return sign;
  return round_to_f32(odd_div(f_to_d(a), f_to_d(b)), rm, flags);
}

uint32_t aby_f_sqrt(uint32_t a, int rm, int *flags) {
  if (f_is_nan(a)) return nan_result(f_is_snan(a), flags);
  if (f_is_zero(a)) return a;
  if (a & SIGN_BIT) {
    *flags |= FF_NV;
    return CANON_NAN;
  }
  if (f_is_inf(a)) return a;
  return round_to_f32(odd_sqrt(f_to_d(a)), rm, flags);
}

uint32_t aby_f_fma(uint32_t a, uint32_t b, uint32_t c, int negate_product, int negate_addend,
                   int rm, int *flags) {
  int product_invalid = (f_is_inf(a) && f_is_zero(b)) || (f_is_zero(a) && f_is_inf(b));
  if (f_is_nan(a) || f_is_nan(b) || f_is_nan(c)) {
    if (product_invalid || f_is_snan(a) || f_is_snan(b) || f_is_snan(c)) *flags |= FF_NV;
    return CANON_NAN;
  }
  if (product_invalid) {
    *flags |= FF_NV;
    return CANON_NAN;
  }
  uint32_t product_sign = ((a ^ b) & SIGN_BIT) ^ (negate_product ? SIGN_BIT : 0);
  uint32_t addend = c ^ (negate_addend ? SIGN_BIT : 0);
  int product_inf = f_is_inf(a) || f_is_inf(b);
  if (product_inf && f_is_inf(addend) && ((addend & SIGN_BIT) != product_sign)) {
    *flags |= FF_NV;
    return CANON_NAN;
  }
  if (product_inf) return product_sign | 0x7F800000u;
  if (f_is_inf(addend)) return addend;
  double product = f_to_d(a) * f_to_d(b);
  if (product_sign != ((d_bits(product) >> 32) & SIGN_BIT)) product = -product;
  return sum_result(product, f_to_d(addend), product_sign != 0, (addend >> 31) & 1, rm, flags);
}

uint32_t aby_f_min(uint32_t a, uint32_t b, int is_max, int *flags) {
  if (f_is_snan(a) || f_is_snan(b)) *flags |= FF_NV;
  if (f_is_nan(a) && f_is_nan(b)) return CANON_NAN;
  if (f_is_nan(a)) return b;
  if (f_is_nan(b)) return a;
  if (f_is_zero(a) && f_is_zero(b)) {
    if (is_max) return a & b;
    return a | b;
  }
  double x = f_to_d(a);
  double y = f_to_d(b);
  if (is_max) return x > y ? a : b;
  return x < y ? a : b;
}

uint32_t aby_f_cmp(uint32_t a, uint32_t b, int op, int *flags) {
  if (f_is_nan(a) || f_is_nan(b)) {
    if (op != 0 || f_is_snan(a) || f_is_snan(b)) *flags |= FF_NV;
    return 0;
  }
  double x = f_to_d(a);
  double y = f_to_d(b);
  if (op == 0) return x == y;
  if (op == 1) return x < y;
  return x <= y;
}

uint32_t aby_f_class(uint32_t a) {
  int negative = (a >> 31) & 1;
  uint32_t exp = (a >> 23) & 0xFF;
  uint32_t mant = a & 0x7FFFFF;
  if (exp == 0xFF) {
    if (mant == 0) return negative ? 1u << 0 : 1u << 7;
    return (mant & 0x400000) ? 1u << 9 : 1u << 8;
  }
  if (exp == 0) {
    if (mant == 0) return negative ? 1u << 3 : 1u << 4;
    return negative ? 1u << 2 : 1u << 5;
  }
  return negative ? 1u << 1 : 1u << 6;
}

uint32_t aby_f_to_int(uint32_t a, int is_unsigned, int rm, int *flags) {
  if (f_is_nan(a)) {
    *flags |= FF_NV;
    return is_unsigned ? 0xFFFFFFFFu : 0x7FFFFFFFu;
  }
  double v = f_to_d(a);
  double whole = trunc(v);
  double frac = v - whole;
  if (frac != 0.0) {
    double magnitude = fabs(frac);
    int away = 0;
    switch (rm) {
      case RM_RNE:
        away = magnitude > 0.5 || (magnitude == 0.5 && fmod(whole, 2.0) != 0.0);
        break;
      case RM_RTZ: away = 0; break;
      case RM_RDN: away = v < 0; break;
      case RM_RUP: away = v > 0; break;
      default: away = magnitude >= 0.5; break;
    }
    if (away) whole += v < 0 ? -1.0 : 1.0;
  }
  if (is_unsigned) {
    if (whole < 0.0 || (f_is_inf(a) && (a & SIGN_BIT))) {
      *flags |= FF_NV;
      return 0;
    }
    if (whole > 4294967295.0) {
      *flags |= FF_NV;
      return 0xFFFFFFFFu;
    }
    if (frac != 0.0) *flags |= FF_NX;
    return (uint32_t)whole;
  }
  if (whole > 2147483647.0) {
    *flags |= FF_NV;
    return 0x7FFFFFFFu;
  }
  if (whole < -2147483648.0) {
    *flags |= FF_NV;
    return 0x80000000u;
  }
  if (frac != 0.0) *flags |= FF_NX;
  return (uint32_t)(int32_t)whole;
}

uint32_t aby_f_from_int(uint32_t a, int is_unsigned, int rm, int *flags) {
  double v = is_unsigned ? (double)a : (double)(int32_t)a;
  if (v == 0.0) return 0;
  return round_to_f32(v, rm, flags);
}

uint32_t aby_f_sfu(uint32_t a, int op, int *flags) {
  if (f_is_nan(a)) return nan_result(f_is_snan(a), flags);
  uint32_t sign = a & SIGN_BIT;
  double x = f_to_d(a);
  double r;
  int ignored = 0;
  switch (op) {
    case 0:
      if (f_is_zero(a)) {
        *flags |= FF_DZ;
        return sign | 0x7F800000u;
      }
      if (f_is_inf(a)) return sign;
      r = 1.0 / x;
      break;
    case 1:
      if (f_is_zero(a)) {
        *flags |= FF_DZ;
        return sign | 0x7F800000u;
      }
      if (sign) {
        *flags |= FF_NV;
        return CANON_NAN;
      }
      if (f_is_inf(a)) return 0;
      r = 1.0 / sqrt(x);
      break;
    case 2:
      if (f_is_zero(a)) {
        *flags |= FF_DZ;
        return 0xFF800000u;
      }
      if (sign) {
        *flags |= FF_NV;
        return CANON_NAN;
      }
      if (f_is_inf(a)) return 0x7F800000u;
      if (a == 0x3F800000u) return 0;
      r = log2(x);
      break;
    default:
      if (f_is_inf(a)) return sign ? 0 : 0x7F800000u;
      if (f_is_zero(a)) return 0x3F800000u;
      if (x > 128.0) return 0x7F800000u;
      if (x < -150.0) return 0;
      r = exp2(x);
      break;
  }
  return round_to_f32(r, RM_RNE, &ignored);
}

/* Map binary32 to a monotonic integer so that adjacent values differ by one */
static int64_t f_order(uint32_t a) {
  if (a & SIGN_BIT) return -(int64_t)(a & 0x7FFFFFFF);
  return (int64_t)a;
}

int aby_f_within_ulp(uint32_t expect, uint32_t seen, int max_ulp) {
  if (f_is_nan(expect) || f_is_nan(seen)) return expect == seen;
  int64_t distance = f_order(expect) - f_order(seen);
  if (distance < 0) distance = -distance;
  if (distance <= max_ulp) return 1;
  /* below the normal range any value within reach of the exact result is fine, zero too */
  if ((expect & 0x7F800000u) == 0 && (f_is_zero(seen) || (seen & 0x7F800000u) == 0)) {
    int64_t to_zero = f_order(expect) < 0 ? -f_order(expect) : f_order(expect);
    return f_is_zero(seen) && to_zero <= max_ulp + 0x800000;
  }
  return 0;
}
