// dl_hmr_req_gate: data request valid of one main slot of the redundancy unit. The slot presents
// the own core's valid under the own pass term, both copies' valids under the pair's, the
// majority of the three members' valids under the triple's:
//   valid_o = own AND pass_own  OR  own AND helper AND pass_pair
//          OR majority(own, member 1, member 2) AND pass_triple
// The pass terms come from flops and are one-hot or zero (asserted in dl_hmr); the valids arrive
// late, on the scratchpad grant loop, and have other loads (voters, checkers, slot state).
// Timing: kept as a module of its own in synthesis (keep_hierarchy), so that the mapper, which
// does not see the late arrival of the valids, maps this function alone, in two levels of gates,
// and neither shares its gates with the voters' and checkers' logic on the same valids nor puts
// it behind the buffers that it inserts for those other loads.
// Latency: combinational. No handshake.
(* keep_hierarchy *)
module dl_hmr_req_gate (
  input  logic       own_valid_i,     // the slot's own core (the group's main core)
  input  logic       helper_valid_i,  // the pair's helper
  input  logic [1:0] member_valid_i,  // the triple's members 1 and 2
  input  logic       pass_own_i,      // the slot carries its own core
  input  logic       pass_pair_i,     // the slot carries its pair, which may present a request
  input  logic       pass_triple_i,   // the slot carries its triple, which may present a request
  output logic       valid_o
);

  assign valid_o = (own_valid_i && pass_own_i)
                || (own_valid_i && helper_valid_i && pass_pair_i)
                || (own_valid_i && member_valid_i[0] && pass_triple_i)
                || (own_valid_i && member_valid_i[1] && pass_triple_i)
                || (member_valid_i[0] && member_valid_i[1] && pass_triple_i);

endmodule
