// dl_hmr_hold_gate: hold or clear of one core of the redundancy unit (the core's hold_i or
// clear_i). The output is a term of the core's own (base_i: this unit's flop, ORed outside with
// the recovery unit's hold of the core alone) or a term of the pair or the triple the core is a
// member of (the recovery unit's hold or clear: flops):
//   y_o = base_i  OR  pair_member_i AND any pair_term_i  OR  triple_member_i AND any triple_term_i
// The member inputs are membership flops, one-hot or zero (asserted in dl_hmr).
// Timing: the core's budget takes the output 200 ps after the clock edge, as the last gate of
// its request valid. Kept as a module of its own in synthesis (keep_hierarchy), so that the
// mapper, which does not see that budget, maps this function alone, in at most two levels of
// gates behind the flops, and does not put it behind the buffers that it inserts for the other
// loads of the same flops.
// Latency: combinational. No handshake.
(* keep_hierarchy *)
module dl_hmr_hold_gate #(
  parameter int unsigned NumTerms = 1
) (
  input  logic                base_i,           // the core's own term
  input  logic                pair_member_i,    // the core is a member of its active pair
  input  logic                triple_member_i,  // the core is a member of its active triple
  input  logic [NumTerms-1:0] pair_term_i,      // terms of the pair's group slot
  input  logic [NumTerms-1:0] triple_term_i,    // terms of the triple's group slot
  output logic                y_o
);

  if (NumTerms < 1) begin : gen_terms_check
    $fatal(1, "dl_hmr_hold_gate: NumTerms must be at least 1");
  end

  assign y_o = base_i || (pair_member_i && (|pair_term_i)) || (triple_member_i && (|triple_term_i));

endmodule
