// The FPU reference (fpu_ref.c) over DPI, and the mapping of dl_fpu_op_e onto its operation
// codes, by name, so that the bench does not depend on the package's encoding.
import "DPI-C" function void fpu_ref_compute(
  input int op,
  input int rm,
  input int unsigned a,
  input int unsigned b,
  input int unsigned c,
  output int unsigned value,
  output int unsigned flags
);

// Operation codes of fpu_ref.h (enum fpu_ref_op).
typedef enum int {
  RefAdd, RefSub, RefMul, RefMadd, RefMsub, RefNmsub, RefNmadd, RefDiv, RefSqrt,
  RefSgnj, RefSgnjn, RefSgnjx, RefMin, RefMax, RefEq, RefLt, RefLe, RefClass,
  RefCvtWS, RefCvtWuS, RefCvtSW, RefCvtSWu, RefNumOps
} fpu_ref_op_e;

function automatic fpu_ref_op_e fpu_ref_op(dl_fpu_op_e op);
  case (op)
    FpuAdd:    return RefAdd;
    FpuSub:    return RefSub;
    FpuMul:    return RefMul;
    FpuMadd:   return RefMadd;
    FpuMsub:   return RefMsub;
    FpuNmsub:  return RefNmsub;
    FpuNmadd:  return RefNmadd;
    FpuDiv:    return RefDiv;
    FpuSqrt:   return RefSqrt;
    FpuSgnj:   return RefSgnj;
    FpuSgnjn:  return RefSgnjn;
    FpuSgnjx:  return RefSgnjx;
    FpuMin:    return RefMin;
    FpuMax:    return RefMax;
    FpuEq:     return RefEq;
    FpuLt:     return RefLt;
    FpuLe:     return RefLe;
    FpuClass:  return RefClass;
    FpuCvtWS:  return RefCvtWS;
    FpuCvtWuS: return RefCvtWuS;
    FpuCvtSW:  return RefCvtSW;
    FpuCvtSWu: return RefCvtSWu;
    default:   return RefNumOps;
  endcase
endfunction

// The operation of each reference code (the inverse of fpu_ref_op).
function automatic dl_fpu_op_e fpu_op_of(fpu_ref_op_e code);
  dl_fpu_op_e op;
  op = op.first();
  do begin
    if (fpu_ref_op(op) == code) return op;
    op = op.next();
  end while (op != op.first());
  return FpuAdd;
endfunction

function automatic bit fpu_is_iterative(dl_fpu_op_e op);
  return op inside {FpuDiv, FpuSqrt};
endfunction
