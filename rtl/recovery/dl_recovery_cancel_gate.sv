// dl_recovery_cancel_gate: the cancel of a group's main slot toward its data router. The
// group's own cancel, or the deferral of the access granted in this cycle (the trigger of a
// triple whose majority stands), none while a deferred access is kept:
//   y_o = !block_i && (cancel_i || !nomajority_i && (main_term_i && main_mismatch_i
//                                                    || outvote_term_i && mismatch_i
//                                                    || resync_term_i))
// The terms come from flops and the request's address (early); cancel_i and the three compare
// flags of the redundancy unit are late (the compare chain's budget).
// Timing: kept as a module of its own in synthesis (keep_hierarchy), so that the mapper, which
// does not see the late arrival of the compare flags, maps this function alone in two levels
// behind them and does not merge it with the controller's trigger logic on the same flags.
// Latency: combinational. No handshake.
(* keep_hierarchy *)
module dl_recovery_cancel_gate (
  // early terms (flops, request address)
  input  logic block_i,          // a deferred access is kept: no cancel
  input  logic main_term_i,      // defer on the main core's outvote
  input  logic outvote_term_i,   // defer on a helper's outvote (not deferred by the policy)
  input  logic resync_term_i,    // defer on a RESYNC request
  // late inputs
  input  logic cancel_i,         // the group's cancel
  input  logic mismatch_i,       // the group's outputs differ
  input  logic main_mismatch_i,  // the main core differs from the vote
  input  logic nomajority_i,     // two members differ
  output logic y_o
);

  logic defer;

  assign defer = !nomajority_i && ((main_term_i && main_mismatch_i)
                                   || (outvote_term_i && mismatch_i) || resync_term_i);
  assign y_o = !block_i && (cancel_i || defer);

endmodule
