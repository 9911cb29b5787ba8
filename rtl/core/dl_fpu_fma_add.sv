// dl_fpu_fma_add: stage 2 of the fused multiply-add datapath. Adds the carry-save product
// (placed two bits up in the sum field) and the aligned addend in two carry-propagate adders
// side by side: product + addend (or product - addend, the complement plus a carry-in that is
// left out when addend bits were shifted below the field, so that the sum is the floor of the
// exact difference) and addend - product. The second is taken when the first has no carry out of
// a subtraction (the addend is larger: the result's sign flips; no addend bit was shifted out in
// that case, since a shifted-out addend is below the product), so that no negation follows an
// adder. Then the leading-zero count of the low 51 bits, where a product-anchored sum lies.
// Latency: combinational; the stage register is in dl_fpu_fma. No handshake.
module dl_fpu_fma_add
  import dl_fpu_pkg::*;
(
  input  dl_fpu_fma_s1_t s1_i,
  output dl_fpu_fma_s2_t s2_o
);

  // A signed exponent value as a shift amount from 0 to 76.
  function automatic logic [FmaShiftBits-1:0] clamp_shift(input logic signed [FmaExpBits-1:0] v);
    if (v < 0) begin
      return '0;
    end else if (v > FmaExpBits'(int'(FmaFieldBits))) begin
      return FmaShiftBits'(FmaFieldBits);
    end else begin
      return v[FmaShiftBits-1:0];
    end
  endfunction

  logic [FmaSumBits-1:0] prod_sum;
  logic [FmaSumBits-1:0] prod_carry;
  logic [FmaSumBits-1:0] addend;
  assign prod_sum   = FmaSumBits'({s1_i.prod_sum, 2'b00});
  assign prod_carry = FmaSumBits'({s1_i.prod_carry, 2'b00});
  assign addend     = FmaSumBits'(s1_i.addend);

  // product +- addend
  logic [           2:0][FmaSumBits-1:0] rows_forward;
  logic [FmaSumBits-1:0]                 forward_sum;
  logic [FmaSumBits-1:0]                 forward_carry;
  logic                                  carry_in;
  assign rows_forward[0] = prod_sum;
  assign rows_forward[1] = prod_carry;
  assign rows_forward[2] = s1_i.eff_sub ? {1'b0, ~s1_i.addend} : addend;
  assign carry_in = s1_i.eff_sub && !s1_i.addend_sticky;

  dl_fpu_csa_tree #(
    .Rows (3),
    .Width(FmaSumBits)
  ) i_csa_forward (
    .rows_i (rows_forward),
    .sum_o  (forward_sum),
    .carry_o(forward_carry)
  );

  // addend - product = addend + ~sum + ~carry + 2, the 2 as the carry row's free bit 0 and the
  // carry-in.
  logic [2:0][FmaSumBits-1:0] rows_reverse;
  logic [FmaSumBits-1:0] reverse_sum;
  // verilator lint_off UNUSEDSIGNAL
  logic [FmaSumBits-1:0] reverse_carry;  // lint: bit 0 is always zero and replaced
  // verilator lint_on UNUSEDSIGNAL
  assign rows_reverse[0] = addend;
  assign rows_reverse[1] = ~prod_sum;
  assign rows_reverse[2] = ~prod_carry;

  dl_fpu_csa_tree #(
    .Rows (3),
    .Width(FmaSumBits)
  ) i_csa_reverse (
    .rows_i (rows_reverse),
    .sum_o  (reverse_sum),
    .carry_o(reverse_carry)
  );

  logic [FmaSumBits-1:0] forward;
  // verilator lint_off UNUSEDSIGNAL
  logic [FmaSumBits-1:0] reverse;  // lint: taken only below the addend, so below bit 76
  // verilator lint_on UNUSEDSIGNAL
  assign forward = forward_sum + forward_carry + FmaSumBits'(carry_in);
  assign reverse = reverse_sum + {reverse_carry[FmaSumBits-1:1], 1'b1} + FmaSumBits'(1);

  // In a subtraction the forward sum carries out of the field exactly when product >= addend.
  logic take_reverse;
  assign take_reverse = s1_i.eff_sub && !forward[FmaFieldBits];

  logic [FmaSumBits-1:0] magnitude;
  always_comb begin
    if (take_reverse) begin
      magnitude = {1'b0, reverse[FmaFieldBits-1:0]};
    end else if (s1_i.eff_sub) begin
      magnitude = {1'b0, forward[FmaFieldBits-1:0]};
    end else begin
      magnitude = forward;
    end
  end

  logic [FmaLzcBits-1:0] lzc;
  logic                  lzc_empty;

  dl_lzc #(
    .Width(FmaLowBits),
    .Mode (1'b1)
  ) i_lzc (
    .in_i   (magnitude[FmaLowBits-1:0]),
    .cnt_o  (lzc),
    .empty_o(lzc_empty)
  );

  assign s2_o.sum           = magnitude;
  assign s2_o.sticky        = s1_i.addend_sticky;
  assign s2_o.sign          = s1_i.prod_sign ^ take_reverse;
  assign s2_o.eff_sub       = s1_i.eff_sub;
  assign s2_o.prod_sign     = s1_i.prod_sign;
  assign s2_o.lzc           = lzc;
  assign s2_o.lzc_empty     = lzc_empty;
  assign s2_o.exp_prod      = s1_i.exp_prod;
  assign s2_o.lzc_limit     = clamp_shift(s1_i.exp_prod + FmaExpBits'(1));
  assign s2_o.sub_shamt     = clamp_shift(s1_i.exp_prod + FmaExpBits'(int'(SigBits) + 2));
  assign s2_o.exp_addend    = s1_i.exp_addend;
  assign s2_o.prod_anchored = s1_i.prod_anchored;
  assign s2_o.addend_shamt  = s1_i.addend_shamt;
  assign s2_o.special       = s1_i.special;
  assign s2_o.special_value = s1_i.special_value;
  assign s2_o.special_nv    = s1_i.special_nv;
  assign s2_o.rm            = s1_i.rm;

endmodule
