// fpu_spike_check: cross-check of the FPU reference (fpu_ref.c) against Spike in all five
// rounding modes, RMM included, which C's fesetround lacks.
//   fpu_spike_check gen <vectors> <seed> <prog.S> <vectors.txt>
//     writes an rv32 Zfinx program that runs each vector as one instruction with a static
//     rounding mode, between a clear and a read of fflags, and the vectors it used;
//   fpu_spike_check cmp <vectors.txt> <spike commit log>
//     reads the result (x13) and fflags (x14) of each vector from Spike's --log-commits output
//     and compares them with the reference; prints PASS.
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fpu_ref.h"

static uint64_t rng_state;
static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static const uint32_t specials[] = {
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007fffff, 0x807fffff, 0x00800000,
    0x80800000, 0x7f7fffff, 0xff7fffff, 0x7f800000, 0xff800000, 0x7fc00000, 0x7f800001,
    0x3f800000, 0xbf800000, 0x3f000000, 0x4b000000, 0x4f000000, 0xcf000000, 0x4f800000,
    0x3fc00000, 0x40200000, 0x00c00000, 0x3f800001, 0x4b800001, 0x33000000, 0x34000000};

static uint32_t operand(uint32_t near) {
  uint32_t r = rnd() % 8;
  if (r < 2) return specials[rnd() % (sizeof specials / sizeof specials[0])];
  if (r < 4) {
    int e = (int)((near >> 23) & 0xff) + (int)(rnd() % 5) - 2;
    if (e < 0) e = 0;
    if (e > 254) e = 254;
    return (rnd() & 0x80000000u) | ((uint32_t)e << 23) | (rnd() & 0x7fffffu);
  }
  if (r < 5) return (rnd() & 0xff800000u) | ((rnd() & 0x3u) << (rnd() % 22));
  if (r < 6) return (rnd() & 0x80000000u) | ((rnd() % 2) << 23) | (rnd() & 0x7fffffu);
  return rnd();
}

// An operation whose exact result is a tie between two binary32 values (or two integers):
// x + half an ulp of x, x * 1 + half an ulp, an odd 25-bit integer, k + 0.5 to an integer.
static void halfway(int *op, uint32_t *a, uint32_t *b, uint32_t *c) {
  uint32_t e = 30 + rnd() % 190;
  uint32_t x = (rnd() & 0x80000000u) | (e << 23) | (rnd() & 0x7fffffu);
  uint32_t half_ulp = (rnd() & 0x80000000u) | ((e - 24) << 23);
  switch (rnd() % 4) {
    case 0:
      *op = (rnd() & 1) ? REF_ADD : REF_SUB;
      *a = x;
      *b = half_ulp;
      break;
    case 1:
      *op = REF_MADD + (int)(rnd() % 4);
      *a = x;
      *b = 0x3f800000u;
      *c = half_ulp;
      break;
    case 2:
      *op = (rnd() & 1) ? REF_CVT_S_W : REF_CVT_S_WU;
      *a = (((rnd() & 0x00ffffffu) | 0x01000000u) | 1u) << (rnd() % 7);
      break;
    default: {
      uint32_t n = ((rnd() >> (8 + rnd() % 24)) << 1) | 1u;  // odd, below 2^24
      int p = 31 - __builtin_clz(n);
      *op = (rnd() & 1) ? REF_CVT_W_S : REF_CVT_WU_S;
      *a = ((rnd() % 4 == 0) ? 0x80000000u : 0u) | ((uint32_t)(p - 1 + 127) << 23) |
           ((n << (23 - p)) & 0x7fffffu);
      break;
    }
  }
}

// Assembly of each reference operation on a0, a1, a2 into a3 (rounding mode %s where it has one).
static const char *const asm_fmt[REF_NUM_OPS] = {
    "fadd.s a3, a0, a1, %s",     "fsub.s a3, a0, a1, %s",      "fmul.s a3, a0, a1, %s",
    "fmadd.s a3, a0, a1, a2, %s", "fmsub.s a3, a0, a1, a2, %s", "fnmsub.s a3, a0, a1, a2, %s",
    "fnmadd.s a3, a0, a1, a2, %s", "fdiv.s a3, a0, a1, %s",     "fsqrt.s a3, a0, %s",
    "fsgnj.s a3, a0, a1",        "fsgnjn.s a3, a0, a1",        "fsgnjx.s a3, a0, a1",
    "fmin.s a3, a0, a1",         "fmax.s a3, a0, a1",          "feq.s a3, a0, a1",
    "flt.s a3, a0, a1",          "fle.s a3, a0, a1",           "fclass.s a3, a0",
    "fcvt.w.s a3, a0, %s",       "fcvt.wu.s a3, a0, %s",       "fcvt.s.w a3, a0, %s",
    "fcvt.s.wu a3, a0, %s"};
static const char *const rm_name[5] = {"rne", "rtz", "rdn", "rup", "rmm"};

static int gen(long n, const char *prog, const char *vec) {
  FILE *ps = fopen(prog, "w");
  FILE *vs = fopen(vec, "w");
  if (!ps || !vs) return 1;
  fprintf(ps, "  .section .text.init\n  .globl _start\n_start:\n");
  for (long i = 0; i < n; i++) {
    int op = (int)(rnd() % REF_NUM_OPS);
    int rm = (int)(rnd() % 5);
    uint32_t a = operand(rnd());
    uint32_t b = operand(a);
    uint32_t c = operand(rnd() & 1 ? a : b);
    if (op >= REF_CVT_S_W) a = (rnd() & 1) ? rnd() : (rnd() >> (rnd() % 32));
    if (rnd() % 4 == 0) halfway(&op, &a, &b, &c);
    char insn[64];
    snprintf(insn, sizeof insn, asm_fmt[op], rm_name[rm]);
    fprintf(ps, "  li a0, 0x%08x\n  li a1, 0x%08x\n  li a2, 0x%08x\n  csrwi fflags, 0\n",
            a, b, c);
    fprintf(ps, "  %s\n  csrr a4, fflags\n", insn);
    fprintf(vs, "%d %d %08x %08x %08x\n", op, rm, a, b, c);
  }
  fprintf(ps, "  li t0, 1\n  la t1, tohost\n  sw t0, 0(t1)\n1: j 1b\n");
  fprintf(ps, "  .section .tohost, \"aw\", @progbits\n  .align 6\n  .globl tohost\ntohost: "
              ".dword 0\n  .align 6\n  .globl fromhost\nfromhost: .dword 0\n");
  fclose(ps);
  fclose(vs);
  return 0;
}

static int cmp(const char *vec, const char *log) {
  FILE *vs = fopen(vec, "r");
  FILE *ls = fopen(log, "r");
  if (!vs || !ls) {
    printf("FAIL: cannot open %s or %s\n", vec, log);
    return 1;
  }
  char line[512];
  long checks = 0, errors = 0, rm_checks[5] = {0};
  int op, rm;
  unsigned a, b, c;
  while (fscanf(vs, "%d %d %x %x %x", &op, &rm, &a, &b, &c) == 5) {
    unsigned got = 0, got_flags = 0;
    int have_value = 0, have_flags = 0;
    while (!have_flags && fgets(line, sizeof line, ls)) {
      char *p13 = strstr(line, " x13 0x");
      char *p14 = strstr(line, " x14 0x");
      if (p13 && !have_value) {
        got = (unsigned)strtoul(p13 + 7, 0, 16);
        have_value = 1;
      } else if (p14 && have_value) {
        got_flags = (unsigned)strtoul(p14 + 7, 0, 16);
        have_flags = 1;
      }
    }
    if (!have_flags) {
      printf("FAIL: Spike's log ends before vector %ld\n", checks);
      return 1;
    }
    uint32_t want, want_flags;
    fpu_ref_compute(op, rm, a, b, c, &want, &want_flags);
    checks++;
    rm_checks[rm]++;
    if (got != want || got_flags != want_flags) {
      if (errors < 20) {
        printf("MISMATCH %s rm=%d a=%08x b=%08x c=%08x: spike %08x/%02x ref %08x/%02x\n",
               fpu_ref_op_name(op), rm, a, b, c, got, got_flags, want, want_flags);
      }
      errors++;
    }
  }
  printf("fpu_spike_check: %ld vectors (RNE %ld, RTZ %ld, RDN %ld, RUP %ld, RMM %ld), "
         "%ld mismatches\n", checks, rm_checks[0], rm_checks[1], rm_checks[2], rm_checks[3],
         rm_checks[4], errors);
  if (errors == 0 && checks > 0) {
    printf("PASS\n");
    return 0;
  }
  printf("FAIL\n");
  return 1;
}

int main(int argc, char **argv) {
  if (argc == 6 && !strcmp(argv[1], "gen")) {
    rng_state = strtoull(argv[3], 0, 0);
    if (rng_state == 0) rng_state = 1;
    return gen(atol(argv[2]), argv[4], argv[5]);
  }
  if (argc == 4 && !strcmp(argv[1], "cmp")) return cmp(argv[2], argv[3]);
  fprintf(stderr, "usage: fpu_spike_check gen <n> <seed> <prog.S> <vectors.txt> | "
                  "cmp <vectors.txt> <log>\n");
  return 2;
}
