// dl_fpu_fma_align: stage 1 of the fused multiply-add datapath (add, subtract, multiply and the
// four fused operations). Maps the operation onto (x * y) + z: add and subtract take y = 1.0 and
// z = +-b, multiply takes z = 0 with the product's sign, the negated forms flip the product's or
// the addend's sign. Computes in parallel: the 24x24 significand product as partial products
// reduced to a carry-save pair, the lower and the upper 12 multiplier bits in two trees joined
// by a 4:2 level (no carry propagation in this stage); the product and addend exponents (zero
// operands and subnormals count as exponent 1, a zero product as the smallest exponent, so that
// the addend anchors the result); the addend's right shift into the 76-bit sum field with the
// OR of the bits shifted out; and the special result (NaN, infinity, invalid) from the operand
// classes.
// Latency: combinational; the stage register is in dl_fpu_fma. No handshake.
module dl_fpu_fma_align
  import dl_fpu_pkg::*;
(
  input  dl_fpu_op_e                  op_i,
  input  logic           [RmBits-1:0] rm_i,
  input  logic           [      31:0] a_i,
  input  logic           [      31:0] b_i,
  input  logic           [      31:0] c_i,
  output dl_fpu_fma_s1_t              s1_o
);

  localparam logic [31:0] One = 32'h3F80_0000;
  localparam int unsigned HalfBits = SigBits / 2;  // multiplier bits per tree
  localparam int signed ExpZeroProd = 2 - int'(Bias);  // below every addend exponent by 126 or more
  // Alignment shift minus the sum of the product exponents less the addend exponent.
  localparam int signed ShiftOffset = int'(SigBits) + 3 - int'(Bias);

  // ---------------------------------------------------------------------------------------------
  // Operation mapping onto (x * y) + z
  // ---------------------------------------------------------------------------------------------

  logic is_add;
  logic is_mul;
  logic negate_prod;
  logic negate_addend;
  assign is_add = (op_i == FpuAdd) || (op_i == FpuSub);
  assign is_mul = (op_i == FpuMul);
  assign negate_prod = (op_i == FpuNmsub) || (op_i == FpuNmadd);
  assign negate_addend = (op_i == FpuSub) || (op_i == FpuMsub) || (op_i == FpuNmadd);

  logic [31:0] x;
  logic [31:0] y;
  logic [31:0] z;
  assign x = a_i;
  assign y = is_add ? One : b_i;
  assign z = is_add ? b_i : (is_mul ? 32'h0 : c_i);

  // Subnormal operands need no case of their own, and the addend's zero class none either.
  // verilator lint_off UNUSEDSIGNAL
  dl_fpu_class_t x_cls;
  dl_fpu_class_t y_cls;
  dl_fpu_class_t z_cls;
  // verilator lint_on UNUSEDSIGNAL
  assign x_cls = fpu_classify(x);
  assign y_cls = fpu_classify(y);
  assign z_cls = fpu_classify(z);

  logic prod_sign;
  logic addend_sign;
  assign prod_sign   = x[31] ^ y[31] ^ negate_prod;
  // A multiply adds a zero of the product's own sign, so that an exact zero product keeps it.
  assign addend_sign = is_mul ? prod_sign : (z[31] ^ negate_addend);

  // ---------------------------------------------------------------------------------------------
  // Special results
  // ---------------------------------------------------------------------------------------------

  logic any_snan;
  logic any_qnan;
  logic zero_times_inf;
  logic prod_inf;
  logic inf_minus_inf;
  assign any_snan = x_cls.snan || y_cls.snan || z_cls.snan;
  assign any_qnan = x_cls.qnan || y_cls.qnan || z_cls.qnan;
  assign zero_times_inf = (x_cls.infinity && y_cls.zero) || (x_cls.zero && y_cls.infinity);
  assign prod_inf = x_cls.infinity || y_cls.infinity;
  assign inf_minus_inf = prod_inf && z_cls.infinity && (prod_sign != addend_sign);

  // 0 * inf is invalid even with a quiet NaN addend.
  always_comb begin
    s1_o.special       = 1'b1;
    s1_o.special_nv    = 1'b0;
    s1_o.special_value = CanonicalNan;
    if (any_snan || zero_times_inf) begin
      s1_o.special_nv = 1'b1;
    end else if (any_qnan) begin
      s1_o.special_nv = 1'b0;
    end else if (inf_minus_inf) begin
      s1_o.special_nv = 1'b1;
    end else if (prod_inf) begin
      s1_o.special_value = {prod_sign, InfMag};
    end else if (z_cls.infinity) begin
      s1_o.special_value = {addend_sign, InfMag};
    end else begin
      s1_o.special = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Exponents and the alignment shift amount
  // ---------------------------------------------------------------------------------------------

  logic [SigBits-1:0] x_sig;
  logic [SigBits-1:0] y_sig;
  logic [SigBits-1:0] z_sig;
  assign x_sig = {x_cls.normal, x[FracBits-1:0]};
  assign y_sig = {y_cls.normal, y[FracBits-1:0]};
  assign z_sig = {z_cls.normal, z[FracBits-1:0]};

  // Effective biased exponents: a subnormal or zero operand counts as exponent 1.
  logic signed [FmaExpBits-1:0] x_exp;
  logic signed [FmaExpBits-1:0] y_exp;
  logic signed [FmaExpBits-1:0] z_exp;
  assign x_exp = FmaExpBits'({x[30:23] == '0 ? 8'd1 : x[30:23]});
  assign y_exp = FmaExpBits'({y[30:23] == '0 ? 8'd1 : y[30:23]});
  assign z_exp = FmaExpBits'({z[30:23] == '0 ? 8'd1 : z[30:23]});

  logic                         prod_zero;
  logic signed [FmaExpBits-1:0] exp_prod;
  assign prod_zero = x_cls.zero || y_cls.zero;
  assign exp_prod  = prod_zero ? FmaExpBits'(ExpZeroProd) : (x_exp + y_exp - FmaExpBits'(Bias));

  // The addend shifts right by 27 - (z_exp - exp_prod) = x_exp + y_exp - z_exp - 100: one
  // three-input sum of the operand exponents, not in series with exp_prod, clamped to 0 (the
  // addend wholly above the product, or a zero product) and to 76 (wholly below the field).
  logic signed [FmaExpBits-1:0] shift_raw;
  assign shift_raw = x_exp + y_exp - z_exp + FmaExpBits'(ShiftOffset);

  logic [FmaShiftBits-1:0] addend_shamt;
  always_comb begin
    if (prod_zero || (shift_raw <= 0)) begin
      addend_shamt = '0;
    end else if (shift_raw >= FmaExpBits'(int'(FmaFieldBits))) begin
      addend_shamt = FmaShiftBits'(FmaFieldBits);
    end else begin
      addend_shamt = shift_raw[FmaShiftBits-1:0];
    end
  end

  // The addend at the top of the field, shifted right; the bits below the field form a sticky
  // bit.
  logic [FmaFieldBits+SigBits-1:0] addend_wide;
  assign addend_wide = {z_sig, {FmaFieldBits{1'b0}}} >> addend_shamt;

  // ---------------------------------------------------------------------------------------------
  // Significand product in carry-save form
  // ---------------------------------------------------------------------------------------------

  logic [HalfBits-1:0][FmaProdBits-1:0] rows_low;
  logic [HalfBits-1:0][FmaProdBits-1:0] rows_high;
  always_comb begin
    for (int j = 0; j < HalfBits; j++) begin
      rows_low[j]  = FmaProdBits'(x_sig & {SigBits{y_sig[j]}}) << j;
      rows_high[j] = FmaProdBits'(x_sig & {SigBits{y_sig[j+HalfBits]}}) << (j + HalfBits);
    end
  end

  logic [3:0][FmaProdBits-1:0] rows_half;

  dl_fpu_csa_tree #(
    .Rows (HalfBits),
    .Width(FmaProdBits)
  ) i_tree_low (
    .rows_i (rows_low),
    .sum_o  (rows_half[0]),
    .carry_o(rows_half[1])
  );

  dl_fpu_csa_tree #(
    .Rows (HalfBits),
    .Width(FmaProdBits)
  ) i_tree_high (
    .rows_i (rows_high),
    .sum_o  (rows_half[2]),
    .carry_o(rows_half[3])
  );

  dl_fpu_csa_tree #(
    .Rows (4),
    .Width(FmaProdBits)
  ) i_tree_join (
    .rows_i (rows_half),
    .sum_o  (s1_o.prod_sum),
    .carry_o(s1_o.prod_carry)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage outputs
  // ---------------------------------------------------------------------------------------------

  assign s1_o.addend = addend_wide[FmaFieldBits+SigBits-1:SigBits];
  assign s1_o.addend_sticky = |addend_wide[SigBits-1:0];
  assign s1_o.eff_sub = prod_sign ^ addend_sign;
  assign s1_o.prod_sign = prod_sign;
  assign s1_o.exp_prod = exp_prod;
  assign s1_o.exp_addend = z_exp[ExpBits-1:0];
  // The product anchors the result where the addend is not above it, or at most two bits above
  // it in a subtraction (where cancellation can remove the addend's leading bits): exponent
  // differences <= 0 and <= 2 are shift amounts >= 27 and >= 25.
  assign s1_o.prod_anchored = !prod_zero &&
      ((shift_raw >= FmaExpBits'(int'(SigBits) + 3)) ||
       (s1_o.eff_sub && (shift_raw >= FmaExpBits'(int'(SigBits) + 1))));
  assign s1_o.addend_shamt = addend_shamt;
  assign s1_o.rm = rm_i;

endmodule
