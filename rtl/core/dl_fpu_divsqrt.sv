// dl_fpu_divsqrt: iterative binary32 divide and square root, radix 4 (two result bits per
// cycle), one operation at a time, beside the pipelines of dl_fpu.
// Cycle after acceptance (prepare): operand classes and the special result; subnormal operands
// normalized (leading-zero count and shift); the divisor's multiples 2d and 3d, or the square
// root's radicand with an even exponent. Then one cycle per radix-4 digit: restoring selection
// among three trial subtractions computed side by side (divide: 4r - d, 4r - 2d, 4r - 3d;
// square root: 16r + next four radicand bits - (8q + 1), (16q + 4), (24q + 9)), 14 digits of a
// quotient in [2^26, 2^28) or 13 of a root in [2^25, 2^26); a special result skips them.
// Normalize cycle: the one-bit quotient normalization and the shift into the subnormal range
// with its sticky bit. Round cycle: dl_fpu_round, into the result register.
// Latency: start_i at the end of cycle n; done_o from cycle n + 18 (divide) or n + 17 (square
// root) or n + 3 (special result), held with the result until take_i. busy_o from the cycle
// after start_i until the edge of take_i; start_i only when !busy_o. flush_i abandons the
// operation and drops a waiting result.
module dl_fpu_divsqrt
  import dl_fpu_pkg::*;
(
  input  logic                clk_i,
  // verilator lint_off SYNCASYNCNET
  input  logic                rst_ni,    // lint: the disable iff clauses count as a use
  // verilator lint_on SYNCASYNCNET
  // operation accepted at this edge
  input  logic                start_i,
  input  logic                sqrt_i,    // square root of a, else a / b
  input  logic [  RmBits-1:0] rm_i,
  input  logic [        31:0] a_i,
  input  logic [        31:0] b_i,
  input  logic [ TagBits-1:0] tag_i,
  // drop everything at this edge
  input  logic                flush_i,
  // state and result
  output logic                busy_o,
  output logic                done_o,
  output logic [        31:0] result_o,
  output logic [FlagBits-1:0] flags_o,
  output logic [ TagBits-1:0] tag_o,
  // the result is taken at this edge
  input  logic                take_i
);

  localparam int unsigned DivDigits = 14;
  localparam int unsigned SqrtDigits = 13;
  localparam int unsigned CountBits = 4;
  localparam int unsigned QuoBits = 2 * DivDigits;  // 28
  localparam int unsigned DivRemBits = SigBits + 1;  // remainder < 2d < 2^25
  localparam int unsigned RemBits = 34;  // square-root remainder and trials, with sign
  localparam int unsigned RadBits = 28;  // radicand bits not yet consumed
  localparam int unsigned ExpW = 11;  // signed exponents
  localparam int unsigned RoundBits = SigBits + 2;  // significand and two round bits
  localparam logic signed [ExpW-1:0] BiasSigned = ExpW'(int'(Bias));

  typedef enum logic [2:0] {
    StIdle,
    StPrep,
    StIter,
    StNorm,
    StRound,
    StDone
  } state_e;

  // ---------------------------------------------------------------------------------------------
  // Operands, latched at acceptance
  // ---------------------------------------------------------------------------------------------

  logic               sqrt_q;
  logic [ RmBits-1:0] rm_q;
  logic [       31:0] a_q;
  logic [       31:0] b_q;
  logic [TagBits-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      sqrt_q <= sqrt_i;
      rm_q   <= rm_i;
      a_q    <= a_i;
      b_q    <= b_i;
      tag_q  <= tag_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------------------------

  state_e                 state_q;
  state_e                 state_d;
  logic   [CountBits-1:0] count_q;
  logic                   special_q;  // the prepare cycle found a special result

  logic                   prep_special;

  always_comb begin
    state_d = state_q;
    case (state_q)
      StIdle:  if (start_i) state_d = StPrep;
      StPrep:  state_d = prep_special ? StRound : StIter;
      StIter:  if (count_q == '0) state_d = StNorm;
      StNorm:  state_d = StRound;
      StRound: state_d = StDone;
      StDone:  if (take_i) state_d = StIdle;
      default: state_d = StIdle;
    endcase
    if (flush_i) state_d = StIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      count_q   <= '0;
      special_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == StPrep) begin
        count_q   <= CountBits'((sqrt_q ? SqrtDigits : DivDigits) - 1);
        special_q <= prep_special;
      end else if (state_q == StIter) begin
        count_q <= count_q - CountBits'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Prepare: classes, special result, normalization
  // ---------------------------------------------------------------------------------------------

  // Subnormal operands need no case of their own here.
  // verilator lint_off UNUSEDSIGNAL
  dl_fpu_class_t a_cls;
  dl_fpu_class_t b_cls;
  // verilator lint_on UNUSEDSIGNAL
  assign a_cls = fpu_classify(a_q);
  assign b_cls = fpu_classify(b_q);

  logic result_sign;
  assign result_sign = sqrt_q ? a_q[31] : (a_q[31] ^ b_q[31]);

  logic [        31:0] prep_value;
  logic [FlagBits-1:0] prep_flags;
  always_comb begin
    prep_special = 1'b1;
    prep_value   = CanonicalNan;
    prep_flags   = '0;
    if (sqrt_q) begin
      if (a_cls.snan || a_cls.qnan) begin
        prep_flags[FlagNv] = a_cls.snan;
      end else if (a_cls.zero) begin
        prep_value = a_q;  // sqrt(-0) = -0
      end else if (a_q[31]) begin
        prep_flags[FlagNv] = 1'b1;
      end else if (a_cls.infinity) begin
        prep_value = {1'b0, InfMag};
      end else begin
        prep_special = 1'b0;
      end
    end else begin
      if (a_cls.snan || a_cls.qnan || b_cls.snan || b_cls.qnan) begin
        prep_flags[FlagNv] = a_cls.snan || b_cls.snan;
      end else if ((a_cls.infinity && b_cls.infinity) || (a_cls.zero && b_cls.zero)) begin
        prep_flags[FlagNv] = 1'b1;
      end else if (a_cls.infinity) begin
        prep_value = {result_sign, InfMag};
      end else if (b_cls.zero) begin
        prep_value         = {result_sign, InfMag};
        prep_flags[FlagDz] = 1'b1;
      end else if (a_cls.zero || b_cls.infinity) begin
        prep_value = {result_sign, 31'h0};
      end else begin
        prep_special = 1'b0;
      end
    end
  end

  // Subnormal significands shifted to a leading one, exponents lowered by the shift.
  logic [SigBits-1:0] a_sig;
  logic [SigBits-1:0] b_sig;
  logic [        4:0] a_lz;
  logic [        4:0] b_lz;
  // A zero significand is a special result, found from the classes.
  // verilator lint_off UNUSEDSIGNAL
  logic               a_sig_zero;
  logic               b_sig_zero;
  // verilator lint_on UNUSEDSIGNAL
  assign a_sig = {a_cls.normal, a_q[FracBits-1:0]};
  assign b_sig = {b_cls.normal, b_q[FracBits-1:0]};

  dl_lzc #(
    .Width(SigBits),
    .Mode (1'b1)
  ) i_lzc_a (
    .in_i   (a_sig),
    .cnt_o  (a_lz),
    .empty_o(a_sig_zero)
  );

  dl_lzc #(
    .Width(SigBits),
    .Mode (1'b1)
  ) i_lzc_b (
    .in_i   (b_sig),
    .cnt_o  (b_lz),
    .empty_o(b_sig_zero)
  );

  logic [SigBits-1:0] a_norm;
  logic [SigBits-1:0] b_norm;
  assign a_norm = a_sig << a_lz;
  assign b_norm = b_sig << b_lz;

  logic signed [ExpW-1:0] a_exp;
  logic signed [ExpW-1:0] b_exp;
  assign a_exp = ExpW'({a_q[30:23] == '0 ? 8'd1 : a_q[30:23]}) - ExpW'(a_lz);
  assign b_exp = ExpW'({b_q[30:23] == '0 ? 8'd1 : b_q[30:23]}) - ExpW'(b_lz);

  // Square root: an odd unbiased exponent moves one bit into the radicand.
  logic                   a_exp_odd;
  logic signed [ExpW-1:0] sqrt_exp_even;
  assign a_exp_odd     = !a_exp[0];  // biased exponent even: unbiased (biased - 127) odd
  assign sqrt_exp_even = a_exp - BiasSigned - ExpW'(a_exp_odd);

  logic signed [ExpW-1:0] prep_exp;
  assign prep_exp = sqrt_q ? ((sqrt_exp_even >>> 1) + BiasSigned) : (a_exp - b_exp + BiasSigned);

  // ---------------------------------------------------------------------------------------------
  // Iteration registers
  // ---------------------------------------------------------------------------------------------

  logic        [   RemBits-1:0] rem_q;  // divide: r < 2d (low bits); square root: r
  logic        [   QuoBits-1:0] quo_q;
  logic        [   RadBits-1:0] rad_q;
  logic        [DivRemBits-1:0] div1_q;  // 2 x divisor significand
  logic        [DivRemBits+1:0] div3_q;  // its triple
  logic signed [      ExpW-1:0] exp_q;
  logic        [          31:0] special_value_q;
  logic        [  FlagBits-1:0] special_flags_q;

  // Divide digit.
  logic        [DivRemBits+1:0] div_four_r;
  logic        [DivRemBits+2:0] div_trial1;
  logic        [DivRemBits+2:0] div_trial2;
  logic        [DivRemBits+2:0] div_trial3;
  assign div_four_r = {rem_q[DivRemBits-1:0], 2'b00};
  assign div_trial1 = {1'b0, div_four_r} - {2'b00, div1_q};
  assign div_trial2 = {1'b0, div_four_r} - {1'b0, div1_q, 1'b0};
  assign div_trial3 = {1'b0, div_four_r} - {1'b0, div3_q};

  logic [           1:0] div_digit;
  logic [DivRemBits-1:0] div_rem_next;
  always_comb begin
    if (!div_trial3[DivRemBits+2]) begin
      div_digit    = 2'd3;
      div_rem_next = div_trial3[DivRemBits-1:0];
    end else if (!div_trial2[DivRemBits+2]) begin
      div_digit    = 2'd2;
      div_rem_next = div_trial2[DivRemBits-1:0];
    end else if (!div_trial1[DivRemBits+2]) begin
      div_digit    = 2'd1;
      div_rem_next = div_trial1[DivRemBits-1:0];
    end else begin
      div_digit    = 2'd0;
      div_rem_next = div_four_r[DivRemBits-1:0];
    end
  end

  // Square-root digit: root q' = 4q + k, remainder 16r + x - k (8q + k).
  logic [RemBits-1:0] sqrt_t;
  logic [RemBits-1:0] sqrt_q8;
  logic [RemBits-1:0] sqrt_trial1;
  logic [RemBits-1:0] sqrt_trial2;
  logic [RemBits-1:0] sqrt_trial3;
  assign sqrt_t      = {rem_q[RemBits-5:0], rad_q[RadBits-1-:4]};
  assign sqrt_q8     = RemBits'({quo_q, 3'b000});
  assign sqrt_trial1 = sqrt_t - sqrt_q8 - RemBits'(1);
  assign sqrt_trial2 = sqrt_t - {sqrt_q8[RemBits-2:0], 1'b0} - RemBits'(4);
  assign sqrt_trial3 = sqrt_t - {sqrt_q8[RemBits-2:0], 1'b0} - sqrt_q8 - RemBits'(9);

  logic [        1:0] sqrt_digit;
  logic [RemBits-1:0] sqrt_rem_next;
  always_comb begin
    if (!sqrt_trial3[RemBits-1]) begin
      sqrt_digit    = 2'd3;
      sqrt_rem_next = sqrt_trial3;
    end else if (!sqrt_trial2[RemBits-1]) begin
      sqrt_digit    = 2'd2;
      sqrt_rem_next = sqrt_trial2;
    end else if (!sqrt_trial1[RemBits-1]) begin
      sqrt_digit    = 2'd1;
      sqrt_rem_next = sqrt_trial1;
    end else begin
      sqrt_digit    = 2'd0;
      sqrt_rem_next = sqrt_t;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StPrep) begin
      // Divide: r0 = a, d' = 2b, so that r0 < d' and 14 digits give a * 2^27 / b. Square
      // root: the radicand (a, or 2a for an odd exponent) followed by zeros, 13 digits of four
      // bits.
      rem_q           <= sqrt_q ? '0 : RemBits'(a_norm);
      quo_q           <= '0;
      rad_q           <= a_exp_odd ? {a_norm, 4'b0000} : {1'b0, a_norm, 3'b000};
      div1_q          <= {b_norm, 1'b0};
      div3_q          <= {1'b0, b_norm, 1'b0} + {b_norm, 2'b00};
      exp_q           <= prep_exp;
      special_value_q <= prep_value;
      special_flags_q <= prep_flags;
    end else if (state_q == StIter) begin
      if (sqrt_q) begin
        rem_q <= sqrt_rem_next;
        quo_q <= {quo_q[QuoBits-3:0], sqrt_digit};
        rad_q <= {rad_q[RadBits-5:0], 4'b0000};
      end else begin
        rem_q <= RemBits'(div_rem_next);
        quo_q <= {quo_q[QuoBits-3:0], div_digit};
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Normalize: one-bit quotient normalization, subnormal shift
  // ---------------------------------------------------------------------------------------------

  logic                        rem_nonzero;
  logic        [RoundBits-1:0] pre_sig;  // significand and two round bits
  logic                        pre_sticky;
  logic signed [     ExpW-1:0] pre_exp;
  assign rem_nonzero = (rem_q != '0);
  always_comb begin
    if (sqrt_q) begin
      pre_sig    = quo_q[RoundBits-1:0];
      pre_sticky = rem_nonzero;
      pre_exp    = exp_q;
    end else if (quo_q[QuoBits-1]) begin
      pre_sig    = quo_q[QuoBits-1-:RoundBits];
      pre_sticky = rem_nonzero || quo_q[1] || quo_q[0];
      pre_exp    = exp_q;
    end else begin
      pre_sig    = quo_q[QuoBits-2-:RoundBits];
      pre_sticky = rem_nonzero || quo_q[0];
      pre_exp    = exp_q - ExpW'(1);
    end
  end

  // Below exponent 1 the result shifts right by 1 - exponent (at most the whole significand and
  // its round bits), the bits shifted out joining the sticky bit.
  localparam int unsigned ShiftBits = 5;
  logic                        subnormal;
  logic        [ShiftBits-1:0] sub_shamt;
  logic signed [     ExpW-1:0] sub_dist;
  assign subnormal = (pre_exp < ExpW'(1));
  assign sub_dist = ExpW'(1) - pre_exp;
  assign sub_shamt = (sub_dist > ExpW'(int'(RoundBits))) ? ShiftBits'(RoundBits)
                                                   : ShiftBits'(sub_dist);

  logic [2*RoundBits-1:0] sub_wide;
  assign sub_wide = {pre_sig, {RoundBits{1'b0}}} >> (subnormal ? sub_shamt : '0);

  logic [        9:0] norm_exp_q;
  logic [SigBits-1:0] norm_sig_q;
  logic               norm_round_q;
  logic               norm_round2_q;
  logic               norm_sticky_q;
  always_ff @(posedge clk_i) begin
    if (state_q == StNorm) begin
      norm_exp_q    <= subnormal ? '0 : pre_exp[9:0];
      norm_sig_q    <= sub_wide[2*RoundBits-1-:SigBits];
      norm_round_q  <= sub_wide[RoundBits+1];
      norm_round2_q <= sub_wide[RoundBits];
      norm_sticky_q <= pre_sticky || (|sub_wide[RoundBits-1:0]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Round
  // ---------------------------------------------------------------------------------------------

  logic [31:0] round_value;
  logic        round_overflow;
  logic        round_underflow;
  logic        round_inexact;

  dl_fpu_round i_round (
    .sign_i     (result_sign),
    .exp_i      (norm_exp_q),
    .sig_i      (norm_sig_q),
    .round_i    (norm_round_q),
    .round2_i   (norm_round2_q),
    .sticky_i   (norm_sticky_q),
    .rm_i       (rm_q),
    .result_o   (round_value),
    .overflow_o (round_overflow),
    .underflow_o(round_underflow),
    .inexact_o  (round_inexact)
  );

  logic [        31:0] result_q;
  logic [FlagBits-1:0] flags_q;
  always_ff @(posedge clk_i) begin
    if (state_q == StRound) begin
      result_q <= special_q ? special_value_q : round_value;
      flags_q  <= special_q ? special_flags_q
                            : {2'b00, round_overflow, round_underflow, round_inexact};
    end
  end

  assign busy_o   = (state_q != StIdle);
  assign done_o   = (state_q == StDone);
  assign result_o = result_q;
  assign flags_o  = flags_q;
  assign tag_o    = tag_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // One operation at a time.
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("dl_fpu_divsqrt: operation started while busy");
  // A waiting result stays until taken or flushed.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_o && !take_i && !flush_i) |=> (done_o && $stable(
    result_o
  ) && $stable(
    flags_o
  )))
  else $error("dl_fpu_divsqrt: waiting result changed");
  // Only a waiting result is taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> done_o)
  else $error("dl_fpu_divsqrt: result taken while none waits");
  // The divisor significand is normalized whenever a divide iterates.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StIter && !sqrt_q) |-> div1_q[DivRemBits-1])
  else $error("dl_fpu_divsqrt: divisor not normalized");
`endif

endmodule
