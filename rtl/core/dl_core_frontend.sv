// dl_core_frontend: IF and AL stages of dl_core. IF predicts the next 8-byte fetch block in the
// cycle of the fetch (BTB, gshare BHT, return stack) and sends one request per cycle while the
// fetch buffer has a free entry; AL aligns the buffered halfwords into up to two instructions a
// cycle, RVC expanded, for decode.
// Latency: a fetch accepted in cycle t with a one-cycle L0 answer gives its instructions to
// decode in t + 2. A predicted-taken branch costs no bubble. redirect_i in cycle t: fetch_kill_o
// and the new request in t + 1, its instructions in t + 3 on an L0 hit.
// Handshakes: fetch port valid/ready, responses in order, kill as in dl_pkg; instr_o/issue_i:
// slot 0 older, issue_i[1] only with issue_i[0], consumed at the clock edge unless
// issue_stall_i is high. issue_stall_i arrives late (the back end's stall, made from the
// scratchpad grant): it only selects between the fetch buffer's two next read states.
// clear_i: every control flop and the predictor tables return to their reset state, fetch
// waits for fetch_enable_i and restarts at boot_addr_i. hold_i: no new fetch, issue_i ignored,
// responses of requests already sent are written into their entries (space was reserved);
// redirect_i is still taken so that a restore can set the resume address.
module dl_core_frontend #(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload,
  parameter type fetch_req_t = dl_pkg::dl_fetch_req_t,
  parameter type fetch_rsp_t = dl_pkg::dl_fetch_rsp_t
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,  // disable iff counts as a synchronous use
  // verilator lint_on SYNCASYNCNET
  // control
  input logic clear_i,  // synchronous clear
  input logic hold_i,  // freeze
  input logic fetch_enable_i,  // first fetch waits for it
  input logic [31:0] boot_addr_i,
  // fetch port
  output logic fetch_req_valid_o,
  output fetch_req_t fetch_req_o,
  input logic fetch_req_ready_i,
  output logic fetch_kill_o,
  input logic fetch_rsp_valid_i,
  input fetch_rsp_t fetch_rsp_i,
  // to decode
  output dl_core_pkg::fe_instr_t [1:0] instr_o,
  input logic [1:0] issue_i,  // offered slots
  input logic issue_stall_i,  // late: the back end stalls, issue_i is not consumed
  // from the back end
  input dl_core_pkg::redirect_t redirect_i,  // effective next cycle
  input dl_core_pkg::bp_update_t bp_update_i
);

  localparam int unsigned GhrBits = dl_core_pkg::GhrBits;
  localparam int unsigned BufEntries = 4;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_frontend: invalid configuration");
  end

  logic               space;
  logic               fire;
  logic               local_alloc;
  logic               flush;
  logic               drop_rsp;
  logic               spec_fire;
  logic [       31:1] fetch_pc;
  logic               suppress;
  logic               pred_taken;
  logic [        1:0] pred_end;
  logic [       31:1] pred_target;
  logic [GhrBits-1:0] pred_ghr;
  logic               fix_valid;
  logic [       31:1] fix_pc;
  logic [GhrBits-1:0] fix_ghr;
  logic [       31:1] fix_end;
  logic [       31:0] fetch_addr;
  localparam logic [1:0] LastHalfword = 2'd3;

  always_comb begin
    fetch_req_o      = '0;
    fetch_req_o.addr = fetch_addr;
  end

  dl_core_fetch #(
    .Cfg(Cfg)
  ) u_fetch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear_i),
    .hold_i           (hold_i),
    .fetch_enable_i   (fetch_enable_i),
    .boot_addr_i      (boot_addr_i),
    .redirect_i       (redirect_i),
    .fix_valid_i      (fix_valid),
    .fix_pc_i         (fix_pc),
    .space_i          (space),
    .fire_o           (fire),
    .local_alloc_o    (local_alloc),
    .flush_o          (flush),
    .drop_rsp_o       (drop_rsp),
    .spec_fire_o      (spec_fire),
    .fetch_pc_o       (fetch_pc),
    .suppress_o       (suppress),
    .pred_taken_i     (pred_taken),
    .pred_target_i    (pred_target),
    .fetch_req_valid_o(fetch_req_valid_o),
    .fetch_req_addr_o (fetch_addr),
    .fetch_req_ready_i(fetch_req_ready_i),
    .fetch_kill_o     (fetch_kill_o)
  );

  dl_core_bpred #(
    .Cfg(Cfg)
  ) u_bpred (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .hold_i       (hold_i),
    .fetch_pc_i   (fetch_pc),
    .suppress_i   (suppress),
    .pred_taken_o (pred_taken),
    .pred_end_o   (pred_end),
    .pred_target_o(pred_target),
    .ghr_o        (pred_ghr),
    .fire_i       (spec_fire),
    .fire_ready_i (fetch_req_ready_i),
    .redirect_i   (redirect_i.valid),
    .fix_valid_i  (fix_valid && !redirect_i.valid),
    .fix_ghr_i    (fix_ghr),
    .fix_end_i    (fix_end),
    .bp_update_i  (bp_update_i)
  );

  // An error block outside the fabric region carries no prediction.
  dl_core_align #(
    .Cfg       (Cfg),
    .BufEntries(BufEntries)
  ) u_align (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hold_i        (hold_i),
    .flush_i       (flush),
    .alloc_i       (fetch_req_valid_o || local_alloc),
    .alloc_ready_i (fetch_req_ready_i),
    .alloc_local_i (local_alloc),
    .alloc_pc_i    (fetch_pc),
    .alloc_taken_i (pred_taken && !local_alloc),
    .alloc_end_i   (local_alloc ? LastHalfword : pred_end),
    .alloc_target_i(pred_target),
    .alloc_ghr_i   (pred_ghr),
    .space_o       (space),
    .rsp_valid_i   (fetch_rsp_valid_i),
    .rsp_data_i    (fetch_rsp_i.data),
    .rsp_err_i     (fetch_rsp_i.err),
    .drop_rsp_i    (drop_rsp),
    .instr_o       (instr_o),
    .issue_i       (issue_i),
    .issue_stall_i (issue_stall_i),
    .fix_valid_o   (fix_valid),
    .fix_pc_o      (fix_pc),
    .fix_ghr_o     (fix_ghr),
    .fix_end_o     (fix_end)
  );

`ifndef SYNTHESIS
  // Credits: responses never outnumber the requests in flight.
  logic [2:0] inflight_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (flush) begin
      // the requests still in flight are killed in the next cycle
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + 3'(fire) - 3'(fetch_rsp_valid_i && !drop_rsp);
    end
  end
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_rsp_valid_i && !drop_rsp |-> (inflight_q != '0));
  a_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q <= 3'(BufEntries));
`endif

endmodule
