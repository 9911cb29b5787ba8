// dl_hmr_pair: one pair of the redundancy unit: checkers, output gating, held state.
// The pair's output is the main core's bundle. The request check compares the data request
// valid and fields (early: they leave the cores from their EX/MEM registers); the full check
// compares the whole bundle (late). Where the full check fails, while held, or while a recovery
// or lock sequence holds the pair (seq_hold_i, a flop), no fetch valid, kill, flush or debug
// handshake leaves and a presented data request is cancelled; where the request check fails,
// while held or held by a sequence, no data request valid leaves. The data request valid is not
// gated by the full check: the grant is combinational in the same cycle and the full check
// covers the late cancel. A failing full check outside a sequence (seq_busy_i) holds the pair
// from the next cycle until release_i or until it is no longer active. held_o is a flop of its
// own (loaded with the next cycle's mode, en_next_i), so the hold of the cores starts at a flop.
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
  input  logic      en_i,            // pair active
  input  logic      en_next_i,       // pair active in the next cycle
  input  logic      seq_busy_i,      // recovery or lock sequence running
  input  logic      seq_hold_i,      // members held by a sequence (flop)
  input  logic      release_i,       // the sequence ended: leave the held state
  // outputs
  output core_out_t out_o,           // to the main slot (when active)
  output logic      mismatch_o,      // full check failed (late)
  output logic      req_mismatch_o,  // request check failed (early)
  output logic      req_valid_o,     // main data request valid and request check passed
  output logic      held_o           // held and still active
);

  localparam int unsigned OutBits = $bits(core_out_t);
  localparam int unsigned ReqBits = 1 + $bits(main_i.data_req);

  typedef logic [OutBits-1:0] out_vec_t;
  typedef logic [ReqBits-1:0] req_vec_t;

  logic mismatch;
  logic req_mismatch;
  logic held_q;
  logic held;

  dl_hmr_checker #(
    .Width(OutBits)
  ) u_full_check (
    .in0_i     (out_vec_t'(main_i)),
    .in1_i     (out_vec_t'(helper_i)),
    .mismatch_o(mismatch)
  );

  dl_hmr_checker #(
    .Width(ReqBits)
  ) u_req_check (
    .in0_i     (req_vec_t'({main_i.data_req_valid, main_i.data_req})),
    .in1_i     (req_vec_t'({helper_i.data_req_valid, helper_i.data_req})),
    .mismatch_o(req_mismatch)
  );

  logic block_all;  // late: full check, held, or held by a sequence
  logic block_req;  // early: request check, held, or held by a sequence

  assign held      = held_q;
  assign block_all = mismatch || held || seq_hold_i;
  assign block_req = req_mismatch || held || seq_hold_i;

  // A request that leaves in a cycle where the full check fails is cancelled, so it has no side
  // effect.
  assign out_o     = dl_hmr_pkg::hmr_gate_outputs(main_i, block_all, block_req);

  // Held from the cycle after a mismatch until released or no longer active. A rewrite of the
  // mode register does not release it: a held core resumes only after a clear. The flop holds
  // the held state of the next cycle including that cycle's mode, so held_o needs no gate.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_held
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= en_next_i && ((held_q && !release_i) || (en_i && mismatch && !seq_busy_i));
    end
  end

  assign mismatch_o     = mismatch;
  assign req_mismatch_o = req_mismatch;
  assign req_valid_o    = main_i.data_req_valid && !req_mismatch;
  assign held_o         = held;

`ifndef SYNTHESIS
  // The held state is that of an active pair only.
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> en_i)
  else $error("dl_hmr_pair: held while not active");
  // Nothing leaves in a mismatch cycle but a cancelled data request; no data request at all
  // when the request fields differ.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_all |-> !out_o.fetch_req_valid && !out_o.fetch_kill && !out_o.icache_flush
               && !out_o.dbg_reg_req_ready && !out_o.dbg_reg_rsp_valid
               && (!out_o.data_req_valid || out_o.data_cancel))
  else $error("dl_hmr_pair: emitted in a mismatch cycle or held");
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_req |-> !out_o.data_req_valid)
  else $error("dl_hmr_pair: data request left with differing copies or held");
`endif

endmodule
