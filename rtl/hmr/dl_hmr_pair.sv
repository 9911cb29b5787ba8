// dl_hmr_pair: one pair of the redundancy unit: checker, output gating, held state.
// The pair's output is the main core's bundle. The full check compares the whole bundle (late:
// the backup report, the cancel and wake are late in the core). Where it fails, while held, or
// while a recovery or lock sequence holds the pair (seq_hold_i, a flop), no fetch valid, kill,
// flush or debug handshake leaves and a presented data request is cancelled. The data request
// valid leaves when both copies present a request and the pair is neither held nor held by a
// sequence: it is not gated by any compare of the request fields, since the grant returns in
// the same cycle (the scratchpad grant loop leaves this unit 200 ps, less than a compare of the
// request fields takes); a request whose copies differ is cancelled by the full check in its
// grant cycle, so it has no side effect. A failing full check outside a sequence (seq_busy_i)
// holds the pair from the next cycle until release_i or until it is no longer active. held_o
// is a flop of its own (loaded with the next cycle's mode, en_next_i). In a cycle with check_i
// low (an exit is applied) the check does not count: no gating, mismatch_o low, no held state.
// Latency: combinational from the members to out_o and req_valid_o; held_o is registered.
module dl_hmr_pair #(
  parameter type core_out_t = dl_hmr_pkg::core_out_t
) (
  // clock and reset
  input  logic      clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic      rst_ni,
  // verilator lint_on SYNCASYNCNET
  // members' bundles
  input  core_out_t main_i,
  input  core_out_t helper_i,
  // group state
  input  logic      en_i,         // pair active
  input  logic      en_next_i,    // pair active in the next cycle
  input  logic      seq_busy_i,   // recovery or lock sequence running
  input  logic      seq_hold_i,   // members held by a sequence (flop)
  input  logic      release_i,    // the sequence ended: leave the held state
  input  logic      check_i,      // the full check counts in this cycle (early)
  // outputs
  output core_out_t out_o,        // to the main slot (when active)
  output logic      mismatch_o,   // full check failed (late)
  output logic      req_valid_o,  // both copies present a data request
  output logic      held_o,       // held and still active
  output logic      held_next_o   // held in the next cycle
);

  localparam int unsigned OutBits = $bits(core_out_t);

  typedef logic [OutBits-1:0] out_vec_t;

  logic check_fail;
  logic mismatch;
  logic req_valid;
  logic held_q;
  logic held_d;
  logic held;

  dl_hmr_checker #(
    .Width(OutBits)
  ) u_full_check (
    .in0_i     (out_vec_t'(main_i)),
    .in1_i     (out_vec_t'(helper_i)),
    .mismatch_o(check_fail)
  );

  assign mismatch = check_fail && check_i;

  logic block_all;  // late: full check, held, or held by a sequence
  logic block_req;  // early: one copy presents no request, held, or held by a sequence

  assign req_valid = main_i.data_req_valid && helper_i.data_req_valid;
  assign held      = held_q;
  assign block_all = mismatch || held || seq_hold_i;
  assign block_req = !helper_i.data_req_valid || held || seq_hold_i;

  // A request that leaves in a cycle where the full check fails is cancelled, so it has no side
  // effect.
  assign out_o     = dl_hmr_pkg::hmr_gate_outputs(main_i, block_all, block_req);

  // Held from the cycle after a mismatch until released or no longer active. A rewrite of the
  // mode register does not release it: a held core resumes only after a clear. The flop holds
  // the held state of the next cycle including that cycle's mode, so held_o needs no gate.
  assign held_d    = en_next_i && ((held_q && !release_i) || (en_i && mismatch && !seq_busy_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_held
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= held_d;
    end
  end

  assign mismatch_o  = mismatch;
  assign req_valid_o = req_valid;
  assign held_next_o = held_d;
  assign held_o      = held;

`ifndef SYNTHESIS
  // The held state is that of an active pair only.
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> en_i)
  else $error("dl_hmr_pair: held while not active");
  // Nothing leaves in a mismatch cycle but a cancelled data request; no data request unless both
  // copies present one.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_all |-> !out_o.fetch_req_valid && !out_o.fetch_kill && !out_o.icache_flush
               && !out_o.dbg_reg_req_ready && !out_o.dbg_reg_rsp_valid
               && (!out_o.data_req_valid || out_o.data_cancel))
  else $error("dl_hmr_pair: emitted in a mismatch cycle or held");
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_req |-> !out_o.data_req_valid)
  else $error("dl_hmr_pair: data request left from one copy or while held");
`endif

endmodule
