// dl_recovery_release_gate: the release of a group by the recovery sequence controller. In the
// last restore beat the group is released unless that cycle's compare triggers a restart; the
// end of a software reload releases it too:
//   y_o = sw_release_i || last_beat_i && !(dual_i && mismatch_i
//                                          || triple_i && (nomajority_i || main_mismatch_i)
//                                          || outvote_i && mismatch_i)
// The terms come from flops and the mode (early); the three compare flags of the redundancy
// unit are late (the compare chain's budget), and the redundancy unit loads its held, lock and
// split-lock state from the release in the same cycle.
// Timing: kept as a module of its own in synthesis (keep_hierarchy), so that the mapper, which
// does not see the late arrival of the compare flags, maps this function alone in two levels
// behind them and does not merge it with the controller's trigger logic on the same flags.
// Latency: combinational. No handshake.
(* keep_hierarchy *)
module dl_recovery_release_gate (
  // early terms (flops, mode, policy)
  input  logic sw_release_i,     // end of a software reload
  input  logic last_beat_i,      // last restore beat
  input  logic dual_i,           // the group is a pair
  input  logic triple_i,         // the group is a triple
  input  logic outvote_i,        // a triple whose outvoted helper is not deferred by the policy
  // late inputs
  input  logic mismatch_i,       // the group's outputs differ
  input  logic main_mismatch_i,  // the main core differs from the vote
  input  logic nomajority_i,     // two members differ
  output logic y_o
);

  logic trigger;

  assign trigger = (dual_i && mismatch_i) || (triple_i && (nomajority_i || main_mismatch_i))
                || (outvote_i && mismatch_i);
  assign y_o = sw_release_i || (last_beat_i && !trigger);

endmodule
