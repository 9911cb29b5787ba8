// dl_core_late_gate: an AND of a late enable over a value computed from registers, as the last
// gate in front of a port (the core's data request: the hold and clear inputs arrive after the
// request fields are settled).
// Timing: kept as a module of its own in synthesis (keep_hierarchy), so that the mapper, which
// does not see the enable's late arrival, cannot push the enable into the logic of the value.
// The enable's fanout tree is built inside the module.
// Latency: combinational. No handshake.
(* keep_hierarchy *)
module dl_core_late_gate #(
  parameter type T = logic
) (
  input  logic en_i,  // late enable
  input  T     d_i,   // value, passed when en_i is 1
  output T     y_o    // zero when en_i is 0
);

  if ($bits(T) < 1) begin : gen_width_check
    $fatal(1, "dl_core_late_gate: empty type");
  end

  assign y_o = en_i ? d_i : T'('0);

endmodule
