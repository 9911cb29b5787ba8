// dl_hmr_hold_gate: hold or clear of one core of the redundancy unit (the core's hold_i or
// clear_i). The output is a term of the core's own (base) or a term of the pair or the triple
// the core is a member of (the recovery unit's hold or clear: flops):
//   y_o = base  OR  pair_member_i AND any pair_term_i  OR  triple_member_i AND any triple_term_i
// BaseFlop 0: base is base_i (a flop outside, ORed there with the recovery unit's hold of the
// core alone); clk_i and rst_ni are unused. BaseFlop 1: base is a flop of this module loaded
// from base_i every cycle and reset to 0, the copy of a flop outside with the same D input and
// reset (the caller asserts them equal), so that it drives this gate alone.
// The member inputs are the next membership, loaded into membership flops of this module (the
// same membership as the unit's selects, asserted by the caller; one-hot or zero).
// Timing: the core's budget takes the output 200 ps after the clock edge, as the last gate of
// its request valid. Kept as a module of its own in synthesis (keep_hierarchy), so that the
// mapper, which does not see that budget, maps this function alone, in at most two levels of
// gates behind the flops, and does not put it behind the buffers that it inserts for the other
// loads of the same flops; the kept boundary also keeps the flops of this module from being
// merged with flops of the same D input outside (a mode register where a core is in one group
// only).
// Latency: combinational from base_i (BaseFlop 0) and the terms; one cycle from base_i
// (BaseFlop 1) and the member inputs. No handshake.
(* keep_hierarchy *)
module dl_hmr_hold_gate #(
  parameter int unsigned NumTerms = 1,
  parameter bit          BaseFlop = 1'b0
) (
  // clock and reset of the flops
  input  logic                clk_i,
  input  logic                rst_ni,
  // terms
  input  logic                base_i,           // the core's own term, or its next value
  input  logic                pair_member_i,    // next cycle: member of its active pair
  input  logic                triple_member_i,  // next cycle: member of its active triple
  input  logic [NumTerms-1:0] pair_term_i,      // terms of the pair's group slot
  input  logic [NumTerms-1:0] triple_term_i,    // terms of the triple's group slot
  output logic                y_o
);

  if (NumTerms < 1) begin : gen_terms_check
    $fatal(1, "dl_hmr_hold_gate: NumTerms must be at least 1");
  end

  logic base;

  if (BaseFlop) begin : gen_base_flop
    logic base_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_base
      if (!rst_ni) begin
        base_q <= 1'b0;
      end else begin
        base_q <= base_i;
      end
    end

    assign base = base_q;
  end else begin : gen_base_input
    assign base = base_i;
  end

  // Membership flops of this gate alone.
  logic pair_member_q;
  logic triple_member_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_member
    if (!rst_ni) begin
      pair_member_q   <= 1'b0;
      triple_member_q <= 1'b0;
    end else begin
      pair_member_q   <= pair_member_i;
      triple_member_q <= triple_member_i;
    end
  end

  assign y_o = base || (pair_member_q && (|pair_term_i)) || (triple_member_q && (|triple_term_i));

endmodule
