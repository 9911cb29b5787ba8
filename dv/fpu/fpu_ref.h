// fpu_ref: an independent reference of the single-precision RISC-V F/Zfinx operations of
// dl_fpu, written from the RISC-V Unprivileged ISA manual (chapters "F Standard Extension for
// Single-Precision Floating-Point" and "Zfinx Extension") and IEEE 754-2019. The host computes
// each result in binary64 rounded toward zero with the inexact flag ORed into the last bit
// (round to odd), which keeps enough bits for one correct rounding to binary32 (53 >= 2 * 24 +
// 2); the binary32 rounding in the five RISC-V modes, the flags (tininess after rounding), the
// canonical NaN and the special cases are done here in integer arithmetic.
#ifndef FPU_REF_H
#define FPU_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Operation codes of the reference (the bench maps dl_fpu_op_e onto these by name).
enum fpu_ref_op {
  REF_ADD, REF_SUB, REF_MUL, REF_MADD, REF_MSUB, REF_NMSUB, REF_NMADD, REF_DIV, REF_SQRT,
  REF_SGNJ, REF_SGNJN, REF_SGNJX, REF_MIN, REF_MAX, REF_EQ, REF_LT, REF_LE, REF_CLASS,
  REF_CVT_W_S, REF_CVT_WU_S, REF_CVT_S_W, REF_CVT_S_WU, REF_NUM_OPS
};

// Rounding modes (fcsr.frm encoding) and flag bits (fflags order).
enum { RM_RNE = 0, RM_RTZ = 1, RM_RDN = 2, RM_RUP = 3, RM_RMM = 4 };
enum { FL_NX = 1, FL_UF = 2, FL_OF = 4, FL_DZ = 8, FL_NV = 16 };

#define FPU_REF_CANONICAL_NAN 0x7fc00000u

// Computes op on the binary32 (or integer) operands a, b, c with rounding mode rm (0 to 4);
// writes the 32-bit result and the five flags.
void fpu_ref_compute(int op, int rm, uint32_t a, uint32_t b, uint32_t c, uint32_t *value,
                     uint32_t *flags);

const char *fpu_ref_op_name(int op);

#ifdef __cplusplus
}
#endif

#endif
