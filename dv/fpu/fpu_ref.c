// fpu_ref: the reference of dl_fpu's operations (see fpu_ref.h). Compiled with
// -frounding-math: the host's floating-point environment is changed around each binary64
// operation and restored after it.
#include "fpu_ref.h"

#include <fenv.h>
#include <math.h>
#include <string.h>

#define SIGN32 0x80000000u
#define EXP32(x) (((x) >> 23) & 0xffu)
#define FRAC32(x) ((x) & 0x7fffffu)

static int is_nan(uint32_t x) { return EXP32(x) == 0xff && FRAC32(x) != 0; }
static int is_snan(uint32_t x) { return is_nan(x) && !(x & 0x400000u); }
static int is_inf(uint32_t x) { return (x & 0x7fffffffu) == 0x7f800000u; }
static int is_zero(uint32_t x) { return (x & 0x7fffffffu) == 0; }
static int sign_of(uint32_t x) { return (x >> 31) & 1; }

static float u2f(uint32_t u) {
  float f;
  memcpy(&f, &u, 4);
  return f;
}
static uint64_t d2u(double d) {
  uint64_t u;
  memcpy(&u, &d, 8);
  return u;
}

static int msb64(uint64_t m) { return 63 - __builtin_clzll(m); }

// Rounds m / 2^s to an integer in mode rm for a value of sign `sign` (s >= 0; s may exceed the
// width of m). Sets *inexact when bits were dropped.
static uint64_t round_shift(uint64_t m, int s, int sign, int rm, int *inexact) {
  if (s <= 0) {
    *inexact = 0;
    return m;
  }
  if (m == 0) {
    *inexact = 0;
    return 0;
  }
  // Below half a unit of the kept position: only the sticky bit matters.
  if (s > msb64(m) + 1) {
    m = 1;
    s = 2;
  }
  unsigned __int128 wide = m;
  unsigned __int128 mask = (((unsigned __int128)1) << s) - 1;
  unsigned __int128 half = ((unsigned __int128)1) << (s - 1);
  unsigned __int128 rem = wide & mask;
  uint64_t q = (uint64_t)(wide >> s);
  int inc = 0;
  switch (rm) {
    case RM_RNE: inc = (rem > half) || ((rem == half) && (q & 1)); break;
    case RM_RTZ: inc = 0; break;
    case RM_RDN: inc = sign && (rem != 0); break;
    case RM_RUP: inc = !sign && (rem != 0); break;
    case RM_RMM: inc = rem >= half; break;
    default: inc = 0; break;
  }
  *inexact = rem != 0;
  return q + (uint64_t)inc;
}

// The result of an overflow in mode rm: infinity or the largest finite number.
static uint32_t overflow_value(int sign, int rm) {
  int to_inf;
  switch (rm) {
    case RM_RTZ: to_inf = 0; break;
    case RM_RDN: to_inf = sign; break;
    case RM_RUP: to_inf = !sign; break;
    default: to_inf = 1; break;
  }
  return (sign ? SIGN32 : 0u) | (to_inf ? 0x7f800000u : 0x7f7fffffu);
}

// Rounds the nonzero value (-1)^sign * m * 2^e to binary32 in mode rm. The value may carry its
// inexactness in m's last bit (round to odd with at least two bits below binary32's last).
static uint32_t round_f32(int sign, uint64_t m, int e, int rm, uint32_t *flags) {
  int p = msb64(m);
  int exp_val = p + e;  // the unbiased exponent of the exact value
  // Rounding with an unbounded exponent: decides overflow and tininess (after rounding).
  int inexact_unbounded;
  uint64_t q1 = round_shift(m, p - 23, sign, rm, &inexact_unbounded);
  int exp_unbounded = exp_val + ((p >= 23 && q1 >= (1ull << 24)) ? 1 : 0);
  if (p < 23) exp_unbounded = exp_val;
  if (exp_unbounded > 127) {
    *flags |= FL_OF | FL_NX;
    return overflow_value(sign, rm);
  }
  // Rounding to the binary32 grid: the last kept bit weighs 2^-149 at most.
  int s = p - 23;
  if (-149 - e > s) s = -149 - e;
  int inexact;
  uint64_t q;
  int q_exp;  // weight of q's last bit
  if (s >= 0) {
    q = round_shift(m, s, sign, rm, &inexact);
    q_exp = e + s;
  } else {
    q = m << -s;
    q_exp = e + s;
    inexact = 0;
  }
  if (q >= (1ull << 24)) {  // carry out of the significand (q is then exactly 2^24)
    q >>= 1;
    q_exp += 1;
  }
  if (inexact) {
    *flags |= FL_NX;
    if (exp_unbounded < -126) *flags |= FL_UF;
  }
  uint32_t sbit = sign ? SIGN32 : 0u;
  if (q == 0) return sbit;
  if (q < (1ull << 23)) return sbit | (uint32_t)q;  // subnormal (q_exp is -149)
  int biased = q_exp + 23 + 127;
  if (biased >= 255) {  // not reached: overflow was decided above
    *flags |= FL_OF | FL_NX;
    return overflow_value(sign, rm);
  }
  return sbit | ((uint32_t)biased << 23) | ((uint32_t)q & 0x7fffffu);
}

// Rounds a nonzero finite binary64 (round-to-odd) value to binary32.
static uint32_t round_from_double(double d, int rm, uint32_t *flags) {
  uint64_t u = d2u(d);
  int sign = (int)(u >> 63);
  int ef = (int)((u >> 52) & 0x7ff);
  uint64_t m = u & ((1ull << 52) - 1);
  int e;
  if (ef == 0) {
    e = -1074;
  } else {
    m |= 1ull << 52;
    e = ef - 1075;
  }
  return round_f32(sign, m, e, rm, flags);
}

// The binary64 operations, rounded toward zero with inexactness ORed into the last bit.
enum dop { D_ADD, D_MUL, D_FMA, D_DIV, D_SQRT };

static double odd_op(enum dop op, double x, double y, double z) {
  fenv_t saved;
  fegetenv(&saved);
  fesetround(FE_TOWARDZERO);
  feclearexcept(FE_ALL_EXCEPT);
  volatile double vx = x, vy = y, vz = z;
  volatile double r;
  switch (op) {
    case D_ADD: r = vx + vy; break;
    case D_MUL: r = vx * vy; break;
    case D_FMA: r = fma(vx, vy, vz); break;
    case D_DIV: r = vx / vy; break;
    default: r = sqrt(vx); break;
  }
  int inexact = fetestexcept(FE_INEXACT) != 0;
  fesetenv(&saved);
  double res = r;
  if (inexact) {
    uint64_t u = d2u(res) | 1u;
    memcpy(&res, &u, 8);
  }
  return res;
}

static double to_d(uint32_t x) { return (double)u2f(x); }

// The sign of an exact zero sum x + y: the common sign of two zeros of one sign, else + in every
// mode but RDN, where it is -.
static uint32_t zero_sum(int sx, int sy, int both_zero, int rm) {
  if (both_zero && sx == sy) return sx ? SIGN32 : 0u;
  return rm == RM_RDN ? SIGN32 : 0u;
}

static uint32_t ref_add(uint32_t a, uint32_t b, int rm, uint32_t *flags) {
  if (is_nan(a) || is_nan(b)) {
    if (is_snan(a) || is_snan(b)) *flags |= FL_NV;
    return FPU_REF_CANONICAL_NAN;
  }
  if (is_inf(a) && is_inf(b)) {
    if (sign_of(a) != sign_of(b)) {
      *flags |= FL_NV;
      return FPU_REF_CANONICAL_NAN;
    }
    return a;
  }
  if (is_inf(a)) return a;
  if (is_inf(b)) return b;
  double r = odd_op(D_ADD, to_d(a), to_d(b), 0.0);
  if (r == 0.0) return zero_sum(sign_of(a), sign_of(b), is_zero(a) && is_zero(b), rm);
  return round_from_double(r, rm, flags);
}

static uint32_t ref_mul(uint32_t a, uint32_t b, int rm, uint32_t *flags) {
  uint32_t sign = (a ^ b) & SIGN32;
  if (is_nan(a) || is_nan(b)) {
    if (is_snan(a) || is_snan(b)) *flags |= FL_NV;
    return FPU_REF_CANONICAL_NAN;
  }
  if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) {
    *flags |= FL_NV;
    return FPU_REF_CANONICAL_NAN;
  }
  if (is_inf(a) || is_inf(b)) return sign | 0x7f800000u;
  if (is_zero(a) || is_zero(b)) return sign;
  return round_from_double(odd_op(D_MUL, to_d(a), to_d(b), 0.0), rm, flags);
}

// (a * b) + c with one rounding; the caller has applied the negations of the fused forms.
static uint32_t ref_fma(uint32_t a, uint32_t b, uint32_t c, int rm, uint32_t *flags) {
  if (is_snan(a) || is_snan(b) || is_snan(c)) {
    *flags |= FL_NV;
    return FPU_REF_CANONICAL_NAN;
  }
  if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) {
    *flags |= FL_NV;
    return FPU_REF_CANONICAL_NAN;
  }
  if (is_nan(a) || is_nan(b) || is_nan(c)) return FPU_REF_CANONICAL_NAN;
  uint32_t psign = (a ^ b) & SIGN32;
  int p_inf = is_inf(a) || is_inf(b);
  if (p_inf && is_inf(c) && (psign != (c & SIGN32))) {
    *flags |= FL_NV;
    return FPU_REF_CANONICAL_NAN;
  }
  if (p_inf) return psign | 0x7f800000u;
  if (is_inf(c)) return c;
  double r = odd_op(D_FMA, to_d(a), to_d(b), to_d(c));
  if (r == 0.0) {
    int p_zero = is_zero(a) || is_zero(b);
    return zero_sum(psign != 0, sign_of(c), p_zero && is_zero(c), rm);
  }
  return round_from_double(r, rm, flags);
}

static uint32_t ref_div(uint32_t a, uint32_t b, int rm, uint32_t *flags) {
  uint32_t sign = (a ^ b) & SIGN32;
  if (is_nan(a) || is_nan(b)) {
    if (is_snan(a) || is_snan(b)) *flags |= FL_NV;
    return FPU_REF_CANONICAL_NAN;
  }
  if ((is_inf(a) && is_inf(b)) || (is_zero(a) && is_zero(b))) {
    *flags |= FL_NV;
    return FPU_REF_CANONICAL_NAN;
  }
  if (is_inf(a)) return sign | 0x7f800000u;
  if (is_zero(b)) {
    *flags |= FL_DZ;
    return sign | 0x7f800000u;
  }
  if (is_inf(b) || is_zero(a)) return sign;
  return round_from_double(odd_op(D_DIV, to_d(a), to_d(b), 0.0), rm, flags);
}

static uint32_t ref_sqrt(uint32_t a, int rm, uint32_t *flags) {
  if (is_nan(a)) {
    if (is_snan(a)) *flags |= FL_NV;
    return FPU_REF_CANONICAL_NAN;
  }
  if (is_zero(a)) return a;
  if (sign_of(a)) {
    *flags |= FL_NV;
    return FPU_REF_CANONICAL_NAN;
  }
  if (is_inf(a)) return a;
  return round_from_double(odd_op(D_SQRT, to_d(a), 0.0, 0.0), rm, flags);
}

// Key of a non-NaN binary32 in numeric order with -0 below +0.
static uint32_t order_key(uint32_t x) { return sign_of(x) ? ~x : (x | SIGN32); }

static uint32_t ref_minmax(uint32_t a, uint32_t b, int is_max, uint32_t *flags) {
  if (is_snan(a) || is_snan(b)) *flags |= FL_NV;
  if (is_nan(a) && is_nan(b)) return FPU_REF_CANONICAL_NAN;
  if (is_nan(a)) return b;
  if (is_nan(b)) return a;
  int a_less = order_key(a) < order_key(b);
  if (is_max) return a_less ? b : a;
  return a_less ? a : b;
}

// 0 equal, 1 a < b, 2 a > b, for non-NaN values (both zeros equal).
static int compare(uint32_t a, uint32_t b) {
  if (is_zero(a) && is_zero(b)) return 0;
  if (a == b) return 0;
  return order_key(a) < order_key(b) ? 1 : 2;
}

static uint32_t ref_classify(uint32_t a) {
  int s = sign_of(a);
  if (is_nan(a)) return is_snan(a) ? 1u << 8 : 1u << 9;
  if (is_inf(a)) return s ? 1u << 0 : 1u << 7;
  if (is_zero(a)) return s ? 1u << 3 : 1u << 4;
  if (EXP32(a) == 0) return s ? 1u << 2 : 1u << 5;
  return s ? 1u << 1 : 1u << 6;
}

// Float to int32 (is_unsigned 0) or uint32 (1), rounded by rm, saturating with NV.
static uint32_t ref_cvt_to_int(uint32_t a, int is_unsigned, int rm, uint32_t *flags) {
  uint32_t max_pos = is_unsigned ? 0xffffffffu : 0x7fffffffu;
  uint32_t max_neg = is_unsigned ? 0u : 0x80000000u;
  if (is_nan(a)) {
    *flags |= FL_NV;
    return max_pos;
  }
  int s = sign_of(a);
  if (is_inf(a)) {
    *flags |= FL_NV;
    return s ? max_neg : max_pos;
  }
  if (is_zero(a)) return 0;
  uint64_t m = FRAC32(a);
  int ef = (int)EXP32(a);
  int e;
  if (ef == 0) {
    e = -149;
  } else {
    m |= 1u << 23;
    e = ef - 150;
  }
  uint64_t q;
  int inexact = 0;
  if (e >= 0) {
    if (e > 40) {  // far beyond 2^32
      *flags |= FL_NV;
      return s ? max_neg : max_pos;
    }
    q = m << e;
  } else {
    q = round_shift(m, -e, s, rm, &inexact);
  }
  int in_range;
  if (is_unsigned) {
    in_range = s ? (q == 0) : (q <= 0xffffffffull);
  } else {
    in_range = s ? (q <= 0x80000000ull) : (q <= 0x7fffffffull);
  }
  if (!in_range) {
    *flags |= FL_NV;
    return s ? max_neg : max_pos;
  }
  if (inexact) *flags |= FL_NX;
  return s ? (uint32_t)(0u - (uint32_t)q) : (uint32_t)q;
}

static uint32_t ref_cvt_from_int(uint32_t a, int is_unsigned, int rm, uint32_t *flags) {
  int s = !is_unsigned && (a & SIGN32);
  uint64_t m = s ? (uint64_t)(0u - a) : (uint64_t)a;
  if (m == 0) return 0;
  return round_f32(s, m, 0, rm, flags);
}

void fpu_ref_compute(int op, int rm, uint32_t a, uint32_t b, uint32_t c, uint32_t *value,
                     uint32_t *flags) {
  uint32_t f = 0;
  uint32_t v;
  switch (op) {
    case REF_ADD: v = ref_add(a, b, rm, &f); break;
    case REF_SUB: v = ref_add(a, b ^ SIGN32, rm, &f); break;
    case REF_MUL: v = ref_mul(a, b, rm, &f); break;
    case REF_MADD: v = ref_fma(a, b, c, rm, &f); break;
    case REF_MSUB: v = ref_fma(a, b, c ^ SIGN32, rm, &f); break;
    case REF_NMSUB: v = ref_fma(a ^ SIGN32, b, c, rm, &f); break;
    case REF_NMADD: v = ref_fma(a ^ SIGN32, b, c ^ SIGN32, rm, &f); break;
    case REF_DIV: v = ref_div(a, b, rm, &f); break;
    case REF_SQRT: v = ref_sqrt(a, rm, &f); break;
    case REF_SGNJ: v = (a & ~SIGN32) | (b & SIGN32); break;
    case REF_SGNJN: v = (a & ~SIGN32) | (~b & SIGN32); break;
    case REF_SGNJX: v = a ^ (b & SIGN32); break;
    case REF_MIN: v = ref_minmax(a, b, 0, &f); break;
    case REF_MAX: v = ref_minmax(a, b, 1, &f); break;
    case REF_EQ:
      if (is_snan(a) || is_snan(b)) f |= FL_NV;
      v = (!is_nan(a) && !is_nan(b) && compare(a, b) == 0) ? 1u : 0u;
      break;
    case REF_LT:
      if (is_nan(a) || is_nan(b)) f |= FL_NV;
      v = (!is_nan(a) && !is_nan(b) && compare(a, b) == 1) ? 1u : 0u;
      break;
    case REF_LE:
      if (is_nan(a) || is_nan(b)) f |= FL_NV;
      v = (!is_nan(a) && !is_nan(b) && compare(a, b) != 2) ? 1u : 0u;
      break;
    case REF_CLASS: v = ref_classify(a); break;
    case REF_CVT_W_S: v = ref_cvt_to_int(a, 0, rm, &f); break;
    case REF_CVT_WU_S: v = ref_cvt_to_int(a, 1, rm, &f); break;
    case REF_CVT_S_W: v = ref_cvt_from_int(a, 0, rm, &f); break;
    case REF_CVT_S_WU: v = ref_cvt_from_int(a, 1, rm, &f); break;
    default: v = 0xdeadbeefu; f = 0x1f; break;
  }
  *value = v;
  *flags = f;
}

const char *fpu_ref_op_name(int op) {
  static const char *const names[REF_NUM_OPS] = {
      "fadd",  "fsub",  "fmul",   "fmadd",  "fmsub",  "fnmsub",  "fnmadd",   "fdiv",
      "fsqrt", "fsgnj", "fsgnjn", "fsgnjx", "fmin",   "fmax",    "feq",      "flt",
      "fle",   "fclass", "fcvt.w.s", "fcvt.wu.s", "fcvt.s.w", "fcvt.s.wu"};
  return (op >= 0 && op < REF_NUM_OPS) ? names[op] : "?";
}
