// dl_debug_spm_merge: merges the debug module's scratchpad accesses ahead of slave lane 0's
// scratchpad port. Round-robin between the lane and the debug module when both request (the
// pointer moves past the granted side while the other waits); the scratchpad's grant passes to
// the chosen side; the response, exactly one cycle after the grant, is routed by a registered
// copy of the choice. The lane's late cancel passes through for the lane; the debug module
// never cancels.
// Latency: none added (a 2:1 select on the request, an AND on the grant). Handshakes:
// valid/gnt with the response one cycle after the grant on every side.
module dl_debug_spm_merge #(
  parameter type spm_req_t = dl_pkg::dl_spm_req_t,
  parameter type spm_rsp_t = dl_pkg::dl_spm_rsp_t
) (
  // clock and reset
  input  logic     clk_i,
  input  logic     rst_ni,
  // slave lane 0
  input  logic     lane_req_valid_i,
  input  spm_req_t lane_req_i,
  output logic     lane_gnt_o,
  input  logic     lane_cancel_i,
  output logic     lane_rsp_valid_o,
  output spm_rsp_t lane_rsp_o,
  // debug module
  input  logic     dbg_req_valid_i,
  input  spm_req_t dbg_req_i,
  output logic     dbg_gnt_o,
  output logic     dbg_rsp_valid_o,
  output spm_rsp_t dbg_rsp_o,
  // scratchpad port
  output logic     spm_req_valid_o,
  output spm_req_t spm_req_o,
  input  logic     spm_gnt_i,
  output logic     spm_cancel_o,
  input  logic     spm_rsp_valid_i,
  input  spm_rsp_t spm_rsp_i
);

  logic debug_first_q;  // round-robin pointer: the debug module wins a tie
  logic pick_debug;
  logic rsp_debug_q;  // the response of this cycle belongs to the debug module

  assign pick_debug       = dbg_req_valid_i && (!lane_req_valid_i || debug_first_q);
  assign spm_req_valid_o  = lane_req_valid_i || dbg_req_valid_i;
  assign spm_req_o        = pick_debug ? dbg_req_i : lane_req_i;
  assign lane_gnt_o       = spm_gnt_i && !pick_debug;
  assign dbg_gnt_o        = spm_gnt_i && pick_debug;
  assign spm_cancel_o     = lane_cancel_i && !pick_debug;

  assign lane_rsp_valid_o = spm_rsp_valid_i && !rsp_debug_q;
  assign dbg_rsp_valid_o  = spm_rsp_valid_i && rsp_debug_q;
  assign lane_rsp_o       = spm_rsp_i;
  assign dbg_rsp_o        = spm_rsp_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      debug_first_q <= 1'b0;
      rsp_debug_q   <= 1'b0;
    end else begin
      rsp_debug_q <= spm_gnt_i && pick_debug;
      if (spm_gnt_i) begin
        debug_first_q <= !pick_debug;
      end
    end
  end

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lane_gnt_o && dbg_gnt_o));
  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lane_gnt_o |-> lane_req_valid_i) and (dbg_gnt_o |-> dbg_req_valid_i));
  a_rsp_after_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spm_rsp_valid_i |-> $past(spm_gnt_i));
  a_debug_never_cancels :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_gnt_o |-> !spm_cancel_o);
`endif

endmodule
