// dl_core_late_gate: a value forced to zero by any of a few late inputs, as the last gate in
// front of a port (the core's data request valid: the hold and clear inputs arrive after the
// request register has settled).
// Timing: kept as a module of its own in synthesis (keep_hierarchy), so that the mapper, which
// does not see the late arrival of off_i, cannot push it into the logic of the value or share
// the gate with other loads; the late inputs meet the value in one gate here.
// Latency: combinational. No handshake.
(* keep_hierarchy *)
module dl_core_late_gate #(
  parameter type T = logic,
  parameter int unsigned NumOff = 1
) (
  input  logic [NumOff-1:0] off_i,  // late: any bit high forces the output to zero
  input  T                  d_i,    // value, passed when every bit of off_i is 0
  output T                  y_o
);

  if (($bits(T) < 1) || (NumOff < 1)) begin : gen_width_check
    $fatal(1, "dl_core_late_gate: empty type or no late input");
  end

  assign y_o = (|off_i) ? T'('0) : d_i;

endmodule
