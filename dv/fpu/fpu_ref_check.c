// fpu_ref_check: cross-check of the FPU reference (fpu_ref.c) against the host's binary32
// arithmetic in the four rounding modes C has (fesetround; flags from fetestexcept): add,
// subtract, multiply, the four fused forms (fmaf), divide, square root, the conversions from
// integers, the conversion to int32 where it is in range, and the comparisons. The host gives
// no canonical NaN, so a NaN result is compared as "a NaN". RMM is not in C; it is cross-checked
// against Spike (fpu_spike_check). Usage: fpu_ref_check <vectors per mode> <seed>; prints PASS.
#include <fenv.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <xmmintrin.h>

#include "fpu_ref.h"


static uint64_t rng_state;
static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static uint32_t f2u(float f) {
  uint32_t u;
  memcpy(&u, &f, 4);
  return u;
}
static float u2f(uint32_t u) {
  float f;
  memcpy(&f, &u, 4);
  return f;
}

static const uint32_t specials[] = {
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007fffff, 0x807fffff, 0x00800000,
    0x80800000, 0x7f7fffff, 0xff7fffff, 0x7f800000, 0xff800000, 0x7fc00000, 0x7f800001,
    0xffc00001, 0x3f800000, 0xbf800000, 0x3f000000, 0x4b000000, 0x4f000000, 0xcf000000,
    0x4f800000, 0x00400000, 0x3fffffff, 0x33800000, 0x0c000000, 0x5f800000};

// An operand: special values, random bits, or a value near `near` (exponent-near cases).
static uint32_t operand(uint32_t near) {
  uint32_t r = rnd() % 16;
  if (r < 2) return specials[rnd() % (sizeof specials / sizeof specials[0])];
  if (r < 6) {  // exponent within a few of near's, random sign and significand
    int e = (int)((near >> 23) & 0xff) + (int)(rnd() % 7) - 3;
    if (e < 0) e = 0;
    if (e > 254) e = 254;
    return (rnd() & 0x80000000u) | ((uint32_t)e << 23) | (rnd() & 0x7fffffu);
  }
  if (r < 8) {  // few significand bits set (halfway and exact cases)
    return (rnd() & 0xff800000u) | ((rnd() & 0x7u) << (rnd() % 21));
  }
  if (r < 10) {  // tiny: subnormals and the smallest normals
    return (rnd() & 0x80000000u) | ((rnd() % 3) << 23) | (rnd() & 0x7fffffu);
  }
  return rnd();
}

static const int host_modes[4] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD};
static const int ref_modes[4] = {RM_RNE, RM_RTZ, RM_RDN, RM_RUP};

static uint32_t host_flags(void) {
  uint32_t f = 0;
  if (fetestexcept(FE_INVALID)) f |= FL_NV;
  if (fetestexcept(FE_DIVBYZERO)) f |= FL_DZ;
  if (fetestexcept(FE_OVERFLOW)) f |= FL_OF;
  if (fetestexcept(FE_UNDERFLOW)) f |= FL_UF;
  if (fetestexcept(FE_INEXACT)) f |= FL_NX;
  return f;
}

static int nan32(uint32_t x) { return (x & 0x7fffffffu) > 0x7f800000u; }
static int inf32(uint32_t x) { return (x & 0x7fffffffu) == 0x7f800000u; }
static int zero32(uint32_t x) { return (x & 0x7fffffffu) == 0; }
static int zero_times_inf(uint32_t a, uint32_t b) {
  return (inf32(a) && zero32(b)) || (zero32(a) && inf32(b));
}

static long errors, checks;

static void compare(int op, int rm, uint32_t a, uint32_t b, uint32_t c, uint32_t got,
                    uint32_t got_flags, int result_is_float, int check_flags) {
  uint32_t want, want_flags;
  fpu_ref_compute(op, rm, a, b, c, &want, &want_flags);
  int same;
  if (result_is_float && ((want & 0x7fffffffu) > 0x7f800000u)) {
    same = (got & 0x7fffffffu) > 0x7f800000u;  // any NaN
  } else {
    same = got == want;
  }
  if (check_flags) same = same && (got_flags == want_flags);
  // 0 * inf + quiet NaN: IEEE 754 leaves NV to the implementation; the host does not raise it,
  // RISC-V does (the ISA manual's fused multiply-add rule), and so does the reference.
  if (op >= REF_MADD && op <= REF_NMADD && zero_times_inf(a, b) && nan32(c)) {
    same = (want == 0x7fc00000u) && (want_flags == FL_NV);
  }
  checks++;
  if (!same) {
    if (errors < 20) {
      printf("MISMATCH %s rm=%d a=%08x b=%08x c=%08x: host %08x/%02x ref %08x/%02x\n",
             fpu_ref_op_name(op), rm, a, b, c, got, got_flags, want, want_flags);
    }
    errors++;
  }
}

int main(int argc, char **argv) {
  long n = argc > 1 ? atol(argv[1]) : 100000;
  rng_state = argc > 2 ? strtoull(argv[2], 0, 0) : 1;
  if (rng_state == 0) rng_state = 1;
  for (int mi = 0; mi < 4; mi++) {
    int rm = ref_modes[mi];
    for (long i = 0; i < n; i++) {
      uint32_t a = operand(rnd());
      uint32_t b = operand(a);
      uint32_t c = operand((rnd() & 1) ? a : b);
      if (rnd() % 4 == 0) {  // c near the product's exponent: cancellation in the fused forms
        int e = (int)((a >> 23) & 0xff) + (int)((b >> 23) & 0xff) - 127 + (int)(rnd() % 5) - 2;
        if (e > 0 && e < 255) c = (rnd() & 0x80000000u) | ((uint32_t)e << 23) | (rnd() & 0x7fffff);
      }
      volatile float fa = u2f(a), fb = u2f(b), fc = u2f(c);
      volatile float r;
      volatile int32_t ri;
      fesetround(host_modes[mi]);
#define HOST_OP(OP, EXPR, IS_FLOAT)                                        \
  do {                                                                     \
    feclearexcept(FE_ALL_EXCEPT);                                          \
    r = (EXPR);                                                            \
    uint32_t hf = host_flags();                                            \
    fesetround(FE_TONEAREST);                                              \
    compare(OP, rm, a, b, c, f2u(r), hf, IS_FLOAT, 1);                     \
    fesetround(host_modes[mi]);                                            \
  } while (0)
      HOST_OP(REF_ADD, fa + fb, 1);
      HOST_OP(REF_SUB, fa - fb, 1);
      HOST_OP(REF_MUL, fa * fb, 1);
      HOST_OP(REF_MADD, fmaf(fa, fb, fc), 1);
      HOST_OP(REF_MSUB, fmaf(fa, fb, -fc), 1);
      HOST_OP(REF_NMSUB, fmaf(-fa, fb, fc), 1);
      HOST_OP(REF_NMADD, fmaf(-fa, fb, -fc), 1);
      HOST_OP(REF_DIV, fa / fb, 1);
      HOST_OP(REF_SQRT, sqrtf(fa), 1);
      {  // int32 and uint32 to float
        volatile int32_t ia = (int32_t)a;
        volatile uint32_t ua = a;
        HOST_OP(REF_CVT_S_W, (float)ia, 1);
        HOST_OP(REF_CVT_S_WU, (float)ua, 1);
      }
      {  // float to int32 (cvtss2si follows the rounding mode), in range only
        feclearexcept(FE_ALL_EXCEPT);
        ri = _mm_cvt_ss2si(_mm_set_ss(fa));
        uint32_t hf = host_flags();
        fesetround(FE_TONEAREST);
        if (!(hf & FL_NV)) compare(REF_CVT_W_S, rm, a, b, c, (uint32_t)ri, hf, 0, 1);
        fesetround(host_modes[mi]);
      }
      fesetround(FE_TONEAREST);
      if (!isnan(fa) && !isnan(fb)) {  // comparisons: values (the host's quiet/signaling
                                       // choice of instruction is the compiler's)
        compare(REF_EQ, rm, a, b, c, fa == fb, 0, 0, 0);
        compare(REF_LT, rm, a, b, c, fa < fb, 0, 0, 0);
        compare(REF_LE, rm, a, b, c, fa <= fb, 0, 0, 0);
        if (!(fa == 0.0f && fb == 0.0f)) {
          compare(REF_MIN, rm, a, b, c, f2u(fminf(fa, fb)), 0, 1, 0);
          compare(REF_MAX, rm, a, b, c, f2u(fmaxf(fa, fb)), 0, 1, 0);
        }
      }
    }
  }
  printf("fpu_ref_check: %ld vectors per mode, %ld comparisons, %ld mismatches\n", n, checks,
         errors);
  if (errors == 0 && checks > 0) {
    printf("PASS\n");
    return 0;
  }
  printf("FAIL\n");
  return 1;
}
