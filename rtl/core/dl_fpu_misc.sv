// dl_fpu_misc: the pipelined operations outside the fused multiply-add datapath: sign
// injection, min/max, compare, classify and the conversions between binary32 and 32-bit
// integers. Two computing stages and one delay stage, so that with the result register in
// dl_fpu its latency equals the fused multiply-add datapath's.
// Stage 1 (from the request): sign injection, min/max, compare and classify complete (a 31-bit
// magnitude compare); float-to-integer shifts the significand left by exponent - 126 into a
// 32-bit integer part, a round bit and a sticky bit; integer-to-float takes the magnitude (one
// 32-bit negation) and, beside it, the leading-zero count of a or ~a. Stage 2: float-to-integer
// rounds and negates in one adder ((int ^ sign) + (sign ^ increment)) with the out-of-range
// checks beside it; integer-to-float shifts by the count with a one-bit correction and rounds
// (dl_fpu_round). Stage 3 delays the result.
// Latency: en_i[0] loads stage 1 from the request, en_i[1] stage 2, en_i[2] stage 3, whose
// contents are on result_o / flags_o. No handshake; dl_fpu keeps the valid bits.
module dl_fpu_misc
  import dl_fpu_pkg::*;
(
  input  logic                      clk_i,
  // stage load enables
  input  logic       [         2:0] en_i,
  // operation in stage 0 (the request)
  input  dl_fpu_op_e                op_i,
  input  logic       [  RmBits-1:0] rm_i,
  input  logic       [        31:0] a_i,
  input  logic       [        31:0] b_i,
  // result of stage 3
  output logic       [        31:0] result_o,
  output logic       [FlagBits-1:0] flags_o
);

  localparam logic [31:0] IntMax = 32'h7FFF_FFFF;
  localparam logic [31:0] IntMin = 32'h8000_0000;
  localparam logic [31:0] UintMax = 32'hFFFF_FFFF;
  localparam logic [ExpBits-1:0] ExpHalf = 8'd126;  // 0.5 <= |a| < 1
  localparam logic [ExpBits-1:0] ExpIntTop = 8'd158;  // 2^31 <= |a| < 2^32
  localparam int unsigned CvtBits = 32 + SigBits;  // integer part and the bits below it
  localparam int unsigned CntBits = 5;

  // ---------------------------------------------------------------------------------------------
  // Stage 1: compare, min/max, sign injection, classify
  // ---------------------------------------------------------------------------------------------

  // The second operand's finite classes are not needed.
  // verilator lint_off UNUSEDSIGNAL
  dl_fpu_class_t a_cls;
  dl_fpu_class_t b_cls;
  // verilator lint_on UNUSEDSIGNAL
  assign a_cls = fpu_classify(a_i);
  assign b_cls = fpu_classify(b_i);

  logic a_nan;
  logic b_nan;
  logic any_snan;
  assign a_nan    = a_cls.snan || a_cls.qnan;
  assign b_nan    = b_cls.snan || b_cls.qnan;
  assign any_snan = a_cls.snan || b_cls.snan;

  logic mag_lt;
  logic both_zero;
  logic equal;
  logic less;
  assign mag_lt    = (a_i[30:0] < b_i[30:0]);
  assign both_zero = a_cls.zero && b_cls.zero;
  assign equal     = (a_i == b_i) || both_zero;
  always_comb begin
    if (both_zero) begin
      less = 1'b0;
    end else if (a_i[31] != b_i[31]) begin
      less = a_i[31];
    end else if (!a_i[31]) begin
      less = mag_lt;
    end else begin
      less = !mag_lt && (a_i[30:0] != b_i[30:0]);
    end
  end

  // min/max order -0 below +0.
  logic a_below_b;
  assign a_below_b = both_zero ? (a_i[31] && !b_i[31]) : less;

  logic [31:0] min_max;
  always_comb begin
    if (a_nan && b_nan) begin
      min_max = CanonicalNan;
    end else if (a_nan) begin
      min_max = b_i;
    end else if (b_nan) begin
      min_max = a_i;
    end else if ((op_i == FpuMin) == a_below_b) begin
      min_max = a_i;
    end else begin
      min_max = b_i;
    end
  end

  logic [9:0] class_mask;
  assign class_mask = {
    a_cls.qnan,
    a_cls.snan,
    !a_i[31] && a_cls.infinity,
    !a_i[31] && a_cls.normal,
    !a_i[31] && a_cls.subnormal,
    !a_i[31] && a_cls.zero,
    a_i[31] && a_cls.zero,
    a_i[31] && a_cls.subnormal,
    a_i[31] && a_cls.normal,
    a_i[31] && a_cls.infinity
  };

  logic [31:0] simple_value;
  logic        simple_nv;
  always_comb begin
    simple_value = '0;
    simple_nv    = 1'b0;
    case (op_i)
      FpuSgnj:  simple_value = {b_i[31], a_i[30:0]};
      FpuSgnjn: simple_value = {!b_i[31], a_i[30:0]};
      FpuSgnjx: simple_value = {a_i[31] ^ b_i[31], a_i[30:0]};
      FpuMin, FpuMax: begin
        simple_value = min_max;
        simple_nv    = any_snan;
      end
      FpuEq: begin
        simple_value = 32'(!a_nan && !b_nan && equal);
        simple_nv    = any_snan;
      end
      FpuLt: begin
        simple_value = 32'(!a_nan && !b_nan && less);
        simple_nv    = a_nan || b_nan;
      end
      FpuLe: begin
        simple_value = 32'(!a_nan && !b_nan && (less || equal));
        simple_nv    = a_nan || b_nan;
      end
      FpuClass: simple_value = 32'(class_mask);
      default:  ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 1: float to integer, integer to float
  // ---------------------------------------------------------------------------------------------

  // |a| = sig * 2^(exp - 150); shifting sig left by exp - 126 puts the integer part in bits
  // 55:24 of the result.
  logic [SigBits-1:0] a_sig;
  logic [        5:0] f2i_shamt;
  logic [CvtBits-1:0] f2i_shifted;
  logic               f2i_below_half;
  logic               f2i_big;
  assign a_sig = {a_cls.normal, a_i[FracBits-1:0]};
  assign f2i_below_half = (a_i[30:23] < ExpHalf);
  assign f2i_big = (a_i[30:23] > ExpIntTop);
  assign f2i_shamt = f2i_below_half || f2i_big ? '0 : 6'(a_i[30:23] - ExpHalf);
  assign f2i_shifted = CvtBits'(a_sig) << f2i_shamt;

  logic [31:0] f2i_int;
  logic        f2i_round;
  logic        f2i_sticky;
  always_comb begin
    if (f2i_below_half) begin
      f2i_int    = '0;
      f2i_round  = 1'b0;
      f2i_sticky = !a_cls.zero;
    end else begin
      f2i_int    = f2i_shifted[CvtBits-1:SigBits];
      f2i_round  = f2i_shifted[SigBits-1];
      f2i_sticky = |f2i_shifted[SigBits-2:0];
    end
  end

  // The leading zeros are counted on a or ~a, beside the negation rather than after it:
  // |a| = ~a + 1 has as many leading zeros as ~a or one fewer (one fewer where the increment
  // carries into a new leading bit, ~a == 0 included); stage 2 corrects by one bit.
  logic               i2f_sign;
  logic [       31:0] i2f_mag;
  logic [CntBits-1:0] i2f_lzc;
  logic               i2f_lzc_empty;
  logic [  CntBits:0] i2f_shamt;
  assign i2f_sign  = (op_i == FpuCvtSW) && a_i[31];
  assign i2f_mag   = i2f_sign ? (~a_i + 32'd1) : a_i;
  assign i2f_shamt = i2f_lzc_empty ? (CntBits + 1)'(32) : {1'b0, i2f_lzc};

  dl_lzc #(
    .Width(32),
    .Mode (1'b1)
  ) i_lzc (
    .in_i   (i2f_sign ? ~a_i : a_i),
    .cnt_o  (i2f_lzc),
    .empty_o(i2f_lzc_empty)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage 1 register
  // ---------------------------------------------------------------------------------------------

  dl_fpu_op_e              op_q1;
  logic       [RmBits-1:0] rm_q1;
  logic       [      31:0] simple_value_q1;
  logic                    simple_nv_q1;
  logic                    sign_q1;  // float-to-integer: the operand's sign
  logic                    nan_q1;
  logic                    big_q1;  // |a| >= 2^32 or infinity
  logic       [      31:0] int_q1;  // float-to-integer part; integer-to-float magnitude
  logic                    round_q1;
  logic                    sticky_q1;
  logic       [ CntBits:0] lzc_q1;
  logic                    zero_q1;

  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      op_q1           <= op_i;
      rm_q1           <= rm_i;
      simple_value_q1 <= simple_value;
      simple_nv_q1    <= simple_nv;
      sign_q1         <= (op_i == FpuCvtSW || op_i == FpuCvtSWu) ? i2f_sign : a_i[31];
      nan_q1          <= a_nan;
      big_q1          <= f2i_big;
      int_q1          <= (op_i == FpuCvtSW || op_i == FpuCvtSWu) ? i2f_mag : f2i_int;
      round_q1        <= f2i_round;
      sticky_q1       <= f2i_sticky;
      lzc_q1          <= i2f_shamt;
      zero_q1         <= (a_i == '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: float to integer rounding and range check
  // ---------------------------------------------------------------------------------------------

  logic f2i_up;
  assign f2i_up = fpu_round_up(rm_q1, sign_q1, int_q1[0], round_q1, sticky_q1);

  // Rounded and negated in one adder: -(i + up) = ~i + !up.
  logic [31:0] f2i_value;
  assign f2i_value = (int_q1 ^ {32{sign_q1}}) + 32'(sign_q1 ^ f2i_up);

  logic int_all_ones;
  logic int_low_ones;
  logic int_low_zero;
  assign int_all_ones = (int_q1 == '1);
  assign int_low_ones = (int_q1[30:0] == '1);
  assign int_low_zero = (int_q1[30:0] == '0);

  // Out of range after rounding (2^31 - 1 / -2^31 for int32, 2^32 - 1 / 0 for uint32).
  logic signed_range;
  logic unsigned_range;
  assign signed_range = big_q1 ||
      (!sign_q1 && (int_q1[31] || (int_low_ones && f2i_up))) ||
      (sign_q1 && int_q1[31] && (!int_low_zero || f2i_up));
  assign unsigned_range = big_q1 ||
      (!sign_q1 && int_all_ones && f2i_up) ||
      (sign_q1 && ((int_q1 != '0) || f2i_up));

  logic [        31:0] f2i_result;
  logic [FlagBits-1:0] f2i_flags;
  always_comb begin
    f2i_flags = '0;
    if (op_q1 == FpuCvtWS) begin
      if (nan_q1) begin
        f2i_result = IntMax;
      end else if (signed_range) begin
        f2i_result = sign_q1 ? IntMin : IntMax;
      end else begin
        f2i_result = f2i_value;
      end
      f2i_flags[FlagNv] = nan_q1 || signed_range;
    end else begin
      if (nan_q1) begin
        f2i_result = UintMax;
      end else if (unsigned_range) begin
        f2i_result = sign_q1 ? '0 : UintMax;
      end else begin
        f2i_result = f2i_value;
      end
      f2i_flags[FlagNv] = nan_q1 || unsigned_range;
    end
    f2i_flags[FlagNx] = !f2i_flags[FlagNv] && (round_q1 || sticky_q1);
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: integer to float normalization and rounding
  // ---------------------------------------------------------------------------------------------

  localparam logic [9:0] ExpInt = 10'(Bias + 31);  // exponent of bit 31

  // Shifted into 33 bits: the leading one lands at bit 32 where the count was one too high.
  logic [32:0] i2f_wide;
  logic [31:0] i2f_norm;
  logic [ 9:0] i2f_exp;
  assign i2f_wide = {1'b0, int_q1} << lzc_q1;
  assign i2f_norm = i2f_wide[32] ? i2f_wide[32:1] : i2f_wide[31:0];
  assign i2f_exp  = zero_q1 ? '0 : (ExpInt - 10'(lzc_q1) + 10'(i2f_wide[32]));

  logic [31:0] i2f_result;
  logic        i2f_overflow;
  logic        i2f_underflow;
  logic        i2f_inexact;

  dl_fpu_round i_round (
    .sign_i     (sign_q1 && !zero_q1),
    .exp_i      (i2f_exp),
    .sig_i      (i2f_norm[31-:SigBits]),
    .round_i    (i2f_norm[31-SigBits]),
    .round2_i   (i2f_norm[31-SigBits-1]),
    .sticky_i   (|i2f_norm[31-SigBits-2:0]),
    .rm_i       (rm_q1),
    .result_o   (i2f_result),
    .overflow_o (i2f_overflow),
    .underflow_o(i2f_underflow),
    .inexact_o  (i2f_inexact)
  );

  logic [        31:0] result_d2;
  logic [FlagBits-1:0] flags_d2;
  always_comb begin
    case (op_q1)
      FpuCvtWS, FpuCvtWuS: begin
        result_d2 = f2i_result;
        flags_d2  = f2i_flags;
      end
      FpuCvtSW, FpuCvtSWu: begin
        result_d2 = i2f_result;
        flags_d2  = {2'b00, i2f_overflow, i2f_underflow, i2f_inexact};
      end
      default: begin
        result_d2 = simple_value_q1;
        flags_d2  = {simple_nv_q1, 4'b0000};
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2 and stage 3 (delay) registers
  // ---------------------------------------------------------------------------------------------

  logic [        31:0] result_q2;
  logic [FlagBits-1:0] flags_q2;
  logic [        31:0] result_q3;
  logic [FlagBits-1:0] flags_q3;

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      result_q2 <= result_d2;
      flags_q2  <= flags_d2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      result_q3 <= result_q2;
      flags_q3  <= flags_q2;
    end
  end

  assign result_o = result_q3;
  assign flags_o  = flags_q3;

endmodule
