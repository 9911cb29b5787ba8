// dl_fpu_round: rounding and packing of a finite binary32 result, shared by the fused
// multiply-add datapath, the integer-to-float conversion and the divide/square-root unit.
// Input: sign, biased exponent exp_i (0 for a subnormal or zero result, already denormalized:
// exp_i == 0 has sig_i[23] == 0, exp_i >= 1 has sig_i[23] == 1; exp_i >= 255 is an overflow),
// the 24-bit significand, the first two bits below it (round_i, round2_i) and the OR of the rest.
// Output: the value rounded by rm_i, infinity or the largest finite number by the mode on
// overflow, and OF, UF, NX. The increment adds into the packed exponent and fraction, so that a
// carry out of the fraction moves to the next binade (a subnormal to the smallest normal, the
// largest finite to infinity). Tininess is detected after rounding: a subnormal-range result is
// not tiny only when rounding its 24-bit significand (the kept bits without their last, with
// round_i as last bit) with an unbounded exponent reaches 2^-126.
// Latency: combinational. No handshake.
module dl_fpu_round
  import dl_fpu_pkg::*;
(
  input  logic               sign_i,
  input  logic [        9:0] exp_i,
  // verilator lint_off UNUSEDSIGNAL
  input  logic [SigBits-1:0] sig_i,        // lint: the leading bit follows from exp_i
  // verilator lint_on UNUSEDSIGNAL
  input  logic               round_i,
  input  logic               round2_i,
  input  logic               sticky_i,
  input  logic [ RmBits-1:0] rm_i,
  output logic [       31:0] result_o,
  output logic               overflow_o,
  output logic               underflow_o,
  output logic               inexact_o
);

  localparam logic [9:0] ExpOverflow = 10'd255;

  logic round_up;
  logic inexact;
  assign round_up = fpu_round_up(rm_i, sign_i, sig_i[0], round_i, round2_i || sticky_i);
  assign inexact  = round_i || round2_i || sticky_i;

  // Packed exponent and fraction with the increment.
  logic [30:0] packed_mag;
  logic [30:0] rounded_mag;
  assign packed_mag  = {exp_i[ExpBits-1:0], sig_i[FracBits-1:0]};
  assign rounded_mag = packed_mag + 31'(round_up);

  logic overflow;
  assign overflow = (exp_i >= ExpOverflow) || (rounded_mag[30:FracBits] == '1);

  // On overflow RNE and RMM give infinity, RTZ the largest finite number, RDN and RUP infinity
  // on the side they round toward.
  logic overflow_to_inf;
  always_comb begin
    case (rm_i)
      FpuRtz:  overflow_to_inf = 1'b0;
      FpuRdn:  overflow_to_inf = sign_i;
      FpuRup:  overflow_to_inf = !sign_i;
      default: overflow_to_inf = 1'b1;
    endcase
  end

  // Tininess after rounding: only an all-ones fraction in the subnormal range can round to
  // 2^-126 with an unbounded exponent, with round_i as its last kept bit.
  logic unbounded_up;
  logic tiny;
  assign unbounded_up = fpu_round_up(rm_i, sign_i, round_i, round2_i, sticky_i);
  assign tiny = (exp_i == '0) && !((sig_i[FracBits-1:0] == '1) && round_i && unbounded_up);

  assign result_o = overflow ? {sign_i, (overflow_to_inf ? InfMag : MaxFiniteMag)}
                             : {sign_i, rounded_mag};
  assign overflow_o = overflow;
  assign underflow_o = tiny && inexact && !overflow;
  assign inexact_o = inexact || overflow;

endmodule
