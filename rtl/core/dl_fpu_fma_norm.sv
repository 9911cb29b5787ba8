// dl_fpu_fma_norm: stage 3 of the fused multiply-add datapath. Normalization shift of the sum
// magnitude into a significand, two round bits and a sticky bit, rounded in stage 4 so that the
// shift and the increment are not in series in one cycle. A product-anchored sum is shifted
// left by its leading-zero count so that its leading bit reaches the carry position (bit 76),
// unless the exponent would fall below the subnormal range: then it is shifted only as far as
// the exponent allows and the result is subnormal (exponent 0). An addend-anchored sum undoes
// the alignment shift, so that the addend's leading bit is at bit 75 and the sum's at bit 76, 75
// or 74. A one-bit correction then puts the leading bit at bit 75 (exponent +1 or -1; never
// below exponent 1). An exact zero sum takes + in every mode but RDN where the signs differ,
// and the common sign where they agree.
// Latency: combinational; the stage register is in dl_fpu_fma. No handshake.
module dl_fpu_fma_norm
  import dl_fpu_pkg::*;
(
  input  dl_fpu_fma_s2_t s2_i,
  output dl_fpu_fma_s3_t s3_o
);

  localparam int unsigned LeadPos = FmaFieldBits - 1;  // bit 75: the normalized leading bit
  localparam int unsigned CarryPos = FmaFieldBits;  // bit 76
  localparam int unsigned AnchorShift = SigBits + 2;  // moves bit 50 to bit 76

  // ---------------------------------------------------------------------------------------------
  // Shift amount and exponent before the one-bit correction
  // ---------------------------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  logic signed [FmaExpBits-1:0] exp_lzc;  // lint: used where >= 0, its sign bit clear
  // verilator lint_on UNUSEDSIGNAL
  assign exp_lzc = s2_i.exp_prod - FmaExpBits'(s2_i.lzc) + FmaExpBits'(1);

  logic [FmaShiftBits-1:0] norm_shamt;
  logic [             9:0] norm_exp;
  always_comb begin
    if (s2_i.prod_anchored) begin
      // exp_lzc >= 0 as a short compare of the count with its limit (the subtraction feeds
      // only the exponent).
      if ((FmaShiftBits'(s2_i.lzc) <= s2_i.lzc_limit) && !s2_i.lzc_empty) begin
        norm_shamt = FmaShiftBits'(AnchorShift + FmaShiftBits'(s2_i.lzc));
        norm_exp   = exp_lzc[9:0];
      end else begin
        // Subnormal: the product anchors at exponent >= -1 here, so the amount is >= 25.
        norm_shamt = s2_i.sub_shamt;
        norm_exp   = '0;
      end
    end else begin
      norm_shamt = s2_i.addend_shamt;
      norm_exp   = 10'(s2_i.exp_addend);
    end
  end

  logic [FmaSumBits-1:0] shifted;
  assign shifted = s2_i.sum << norm_shamt;

  // ---------------------------------------------------------------------------------------------
  // One-bit correction: significand, two round bits and the sticky bit
  // ---------------------------------------------------------------------------------------------

  logic [SigBits-1:0] sig;
  logic               round;
  logic               round2;
  logic               sticky;
  logic [        9:0] exp;
  always_comb begin
    if (shifted[CarryPos]) begin
      sig    = shifted[CarryPos-:SigBits];
      round  = shifted[CarryPos-SigBits];
      round2 = shifted[CarryPos-SigBits-1];
      sticky = |shifted[CarryPos-SigBits-2:0];
      exp    = norm_exp + 10'd1;
    end else if (shifted[LeadPos] || (norm_exp <= 10'd1)) begin
      // Normalized, or subnormal at the exponent that cannot go lower.
      sig    = shifted[LeadPos-:SigBits];
      round  = shifted[LeadPos-SigBits];
      round2 = shifted[LeadPos-SigBits-1];
      sticky = |shifted[LeadPos-SigBits-2:0];
      exp    = shifted[LeadPos] ? norm_exp : '0;
    end else begin
      sig    = shifted[LeadPos-1-:SigBits];
      round  = shifted[LeadPos-1-SigBits];
      round2 = shifted[LeadPos-SigBits-2];
      sticky = |shifted[LeadPos-SigBits-3:0];
      exp    = norm_exp - 10'd1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // The sign of an exact zero
  // ---------------------------------------------------------------------------------------------

  logic exact_zero;
  logic sign;
  assign exact_zero = (s2_i.sum == '0) && !s2_i.sticky;
  always_comb begin
    if (!exact_zero) begin
      sign = s2_i.sign;
    end else if (s2_i.eff_sub) begin
      sign = (s2_i.rm == FpuRdn);
    end else begin
      sign = s2_i.prod_sign;
    end
  end

  assign s3_o.sign          = sign;
  assign s3_o.exp           = exp;
  assign s3_o.sig           = sig;
  assign s3_o.round         = round;
  assign s3_o.round2        = round2;
  assign s3_o.sticky        = sticky || s2_i.sticky;
  assign s3_o.rm            = s2_i.rm;

  assign s3_o.special       = s2_i.special;
  assign s3_o.special_value = s2_i.special_value;
  assign s3_o.special_nv    = s2_i.special_nv;

endmodule
