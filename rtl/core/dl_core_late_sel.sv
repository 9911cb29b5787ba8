// dl_core_late_sel: a 2:1 select whose select arrives late in the cycle (the scratchpad grant,
// or a stall made from it), placed right in front of the registers or the port it feeds.
// Both inputs are computed from registers, one for each value of the select; the select picks
// between them as the last gate of the path.
// Timing: kept as a module of its own in synthesis (keep_hierarchy), so that the mapper, which
// does not see the select's late arrival, cannot merge the select back into the deep logic of
// either input. The select's fanout tree is built inside the module.
// Latency: combinational. No handshake.
(* keep_hierarchy *)
module dl_core_late_sel #(
  parameter type T = logic
) (
  input  logic sel_i,   // late select
  input  T     one_i,   // value when sel_i is 1
  input  T     zero_i,  // value when sel_i is 0
  output T     y_o
);

  if ($bits(T) < 1) begin : gen_width_check
    $fatal(1, "dl_core_late_sel: empty type");
  end

  assign y_o = sel_i ? one_i : zero_i;

endmodule
