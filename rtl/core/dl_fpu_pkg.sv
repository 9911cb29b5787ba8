// dl_fpu_pkg: definitions of the single-precision Zfinx floating-point unit dl_fpu.
// The operation encoding, the rounding-mode and flag encodings (the fcsr's), the request and
// response structs, the latencies, and the binary32 field widths and classification shared by
// the unit's parts.
// No logic, no latency.
package dl_fpu_pkg;

  // ---------------------------------------------------------------------------------------------
  // Latencies
  // ---------------------------------------------------------------------------------------------

  // Every pipelined operation: accepted at the end of cycle n, offered on rsp_o in cycle n + 4.
  localparam int unsigned FpuPipeLatency = 4;
  // Divide and square root: at most this many cycles from acceptance to the offered result.
  localparam int unsigned FpuDivSqrtMaxLatency = 20;

  // ---------------------------------------------------------------------------------------------
  // Operations, rounding modes, flags
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [4:0] {
    FpuAdd    = 5'd0,
    FpuSub    = 5'd1,
    FpuMul    = 5'd2,
    FpuMadd   = 5'd3,
    FpuMsub   = 5'd4,
    FpuNmsub  = 5'd5,
    FpuNmadd  = 5'd6,
    FpuDiv    = 5'd7,
    FpuSqrt   = 5'd8,
    FpuSgnj   = 5'd9,
    FpuSgnjn  = 5'd10,
    FpuSgnjx  = 5'd11,
    FpuMin    = 5'd12,
    FpuMax    = 5'd13,
    FpuEq     = 5'd14,
    FpuLt     = 5'd15,
    FpuLe     = 5'd16,
    FpuClass  = 5'd17,
    FpuCvtWS  = 5'd18,
    FpuCvtWuS = 5'd19,
    FpuCvtSW  = 5'd20,
    FpuCvtSWu = 5'd21
  } dl_fpu_op_e;

  // Rounding modes, the fcsr.frm encoding; 5 to 7 are never issued.
  localparam int unsigned RmBits = 3;
  localparam logic [RmBits-1:0] FpuRne = 3'd0;  // to nearest, ties to even
  localparam logic [RmBits-1:0] FpuRtz = 3'd1;  // toward zero
  localparam logic [RmBits-1:0] FpuRdn = 3'd2;  // toward -infinity
  localparam logic [RmBits-1:0] FpuRup = 3'd3;  // toward +infinity
  localparam logic [RmBits-1:0] FpuRmm = 3'd4;  // to nearest, ties away from zero

  // Exception flags, the fcsr.fflags order.
  localparam int unsigned FlagBits = 5;
  localparam int unsigned FlagNv = 4;  // invalid operation
  localparam int unsigned FlagDz = 3;  // divide by zero
  localparam int unsigned FlagOf = 2;  // overflow
  localparam int unsigned FlagUf = 1;  // underflow
  localparam int unsigned FlagNx = 0;  // inexact

  localparam int unsigned TagBits = 8;

  // ---------------------------------------------------------------------------------------------
  // Request and response
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    dl_fpu_op_e         op;
    logic [RmBits-1:0]  rm;   // resolved rounding mode, 0 to 4
    logic [31:0]        a;
    logic [31:0]        b;
    logic [31:0]        c;
    logic [TagBits-1:0] tag;  // returned with the result, not interpreted
  } dl_fpu_req_t;

  typedef struct packed {
    logic [31:0]         value;
    logic [FlagBits-1:0] flags;
    logic [TagBits-1:0]  tag;
  } dl_fpu_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // binary32
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned ExpBits = 8;
  localparam int unsigned FracBits = 23;
  localparam int unsigned SigBits = FracBits + 1;  // significand with its leading bit
  localparam int unsigned Bias = 127;
  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;
  localparam logic [30:0] MaxFiniteMag = 31'h7F7F_FFFF;
  localparam logic [30:0] InfMag = 31'h7F80_0000;

  // Operand classes of a binary32 value.
  typedef struct packed {
    logic zero;
    logic subnormal;
    logic normal;
    logic infinity;
    logic snan;
    logic qnan;
  } dl_fpu_class_t;

  // The sign is not part of the class.
  // verilator lint_off UNUSEDSIGNAL
  function automatic dl_fpu_class_t fpu_classify(input logic [31:0] x);
    dl_fpu_class_t cls;
    logic          exp_zero;
    logic          exp_ones;
    logic          frac_zero;
    exp_zero      = (x[30:23] == '0);
    exp_ones      = (x[30:23] == '1);
    frac_zero     = (x[22:0] == '0);
    cls.zero      = exp_zero && frac_zero;
    cls.subnormal = exp_zero && !frac_zero;
    cls.normal    = !exp_zero && !exp_ones;
    cls.infinity  = exp_ones && frac_zero;
    cls.snan      = exp_ones && !frac_zero && !x[22];
    cls.qnan      = exp_ones && x[22];
    return cls;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------------------------
  // Fused multiply-add datapath: widths and stage registers
  // ---------------------------------------------------------------------------------------------

  // The sum field holds the product (2 x 24 bits, two guard bits below it) and the addend,
  // placed 3 x 24 + 4 bits wide with one carry bit above: the addend's leading bit starts at
  // the field's top and is shifted right by 27 - (addend exponent - product exponent), so that
  // with equal exponents both leading bits are at bit 48.
  localparam int unsigned FmaProdBits = 2 * SigBits;  // 48
  localparam int unsigned FmaFieldBits = 3 * SigBits + 4;  // 76
  localparam int unsigned FmaSumBits = FmaFieldBits + 1;  // 77, with the carry
  localparam int unsigned FmaLowBits = 2 * SigBits + 3;  // 51, where a product-anchored sum lies
  localparam int unsigned FmaShiftBits = 7;  // shift amounts 0 to 76
  localparam int unsigned FmaLzcBits = 6;
  localparam int unsigned FmaExpBits = 11;  // signed biased exponents, -380 to 383

  // Stage 1 to stage 2: carry-save product, aligned addend, exponents, the special result.
  typedef struct packed {
    logic [FmaProdBits-1:0]       prod_sum;
    logic [FmaProdBits-1:0]       prod_carry;
    logic [FmaFieldBits-1:0]      addend;         // aligned, not yet complemented
    logic                         addend_sticky;  // addend bits shifted below the field
    logic                         eff_sub;        // product and addend signs differ
    logic                         prod_sign;      // sign of the product after negation
    logic signed [FmaExpBits-1:0] exp_prod;       // biased exponent of the product
    logic [ExpBits-1:0]           exp_addend;     // biased exponent of the addend, >= 1
    logic                         prod_anchored;  // normalize by the leading-zero count
    logic [FmaShiftBits-1:0]      addend_shamt;
    logic                         special;        // NaN or infinity result
    logic [31:0]                  special_value;
    logic                         special_nv;
    logic [RmBits-1:0]            rm;
  } dl_fpu_fma_s1_t;

  // Stage 2 to stage 3: the magnitude of the sum and its leading-zero count.
  typedef struct packed {
    logic [FmaSumBits-1:0]        sum;
    logic                         sticky;
    logic                         sign;           // sign of a nonzero result
    logic                         eff_sub;
    logic                         prod_sign;
    logic [FmaLzcBits-1:0]        lzc;            // leading zeros of sum[50:0]
    logic                         lzc_empty;
    logic signed [FmaExpBits-1:0] exp_prod;
    logic [ExpBits-1:0]           exp_addend;
    logic                         prod_anchored;
    logic [FmaShiftBits-1:0]      addend_shamt;
    logic                         special;
    logic [31:0]                  special_value;
    logic                         special_nv;
    logic [RmBits-1:0]            rm;
    // Product-anchored normalization from the product exponent, beside the adder: the largest
    // count that keeps the exponent >= 0 (exp_prod + 1, >= 0 where the product anchors), and the
    // subnormal shift amount 26 + exp_prod; both clamped to 0 to 76.
    logic [FmaShiftBits-1:0]      lzc_limit;
    logic [FmaShiftBits-1:0]      sub_shamt;
  } dl_fpu_fma_s2_t;

  // Stage 3 to stage 4: the normalized significand with two round bits and a sticky bit, the
  // special result beside it.
  typedef struct packed {
    logic               sign;
    logic [9:0]         exp;            // biased, 0 in the subnormal range
    logic [SigBits-1:0] sig;
    logic               round;
    logic               round2;
    logic               sticky;
    logic [RmBits-1:0]  rm;
    logic               special;
    logic [31:0]        special_value;
    logic               special_nv;
  } dl_fpu_fma_s3_t;

  // Pipelined operations computed outside the fused multiply-add datapath.
  function automatic logic fpu_is_misc(input dl_fpu_op_e op);
    return (op >= FpuSgnj);
  endfunction

  function automatic logic fpu_is_divsqrt(input dl_fpu_op_e op);
    return (op == FpuDiv) || (op == FpuSqrt);
  endfunction

  // Rounding increment from the kept value's last bit, the first dropped bit and the OR of the
  // bits below it.
  function automatic logic fpu_round_up(input logic [RmBits-1:0] rm, input logic sign,
                                        input logic lsb, input logic round, input logic sticky);
    logic up;
    case (rm)
      FpuRne:  up = round && (sticky || lsb);
      FpuRtz:  up = 1'b0;
      FpuRdn:  up = sign && (round || sticky);
      FpuRup:  up = !sign && (round || sticky);
      FpuRmm:  up = round;
      default: up = 1'b0;
    endcase
    return up;
  endfunction

endpackage
