// dl_core_fetch: IF stage. Holds the fetch address and sends one 8-byte-aligned fetch request
// per cycle while the fetch buffer has a free entry (space_i counts entries in flight and
// filled alike). The next address comes in the same cycle from the predictor (taken target)
// or the sequential block, so a predicted-taken branch costs no bubble.
// fetch_req_valid_o stays high with a stable address until accepted, except in a kill cycle and
// while hold_i is high (withdrawn, presented again with the same address after the hold). A
// block outside the fabric region (address bit 31 clear) is not sent: it is allocated as an
// error block (local_alloc_o) and fetching stops until the next redirect.
// Redirect (redirect_i, or fix_valid_i from align): the buffer is flushed at the end of that
// cycle (flush_o); in the next cycle fetch_kill_o is high, responses are dropped (drop_rsp_o)
// and the request for the new address may go out. clear_i acts as a redirect to boot_addr_i.
// Fetch starts one cycle after fetch_enable_i is first seen after reset or clear.
// Timing: the request port is driven by registers of its own (a copy of the fetch address
// register, which itself fans out into the predictor lookup), hold_i meeting the valid in one
// gate. fetch_req_ready_i may arrive late (it can depend on what the redundancy unit lets
// through to the L0): the registers that an acceptance changes (fetch address, suppress flag,
// and in the predictor and the fetch buffer the speculative state and the allocation) take
// their next value for both outcomes, and the ready selects last.
module dl_core_fetch #(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,  // the disable iff clauses count as a synchronous use
  // verilator lint_on SYNCASYNCNET
  input logic clear_i,
  input logic hold_i,
  input logic fetch_enable_i,
  // verilator lint_off UNUSEDSIGNAL
  input logic [31:0] boot_addr_i,  // bit 0: instructions are 2-byte aligned
  // verilator lint_on UNUSEDSIGNAL
  // redirects
  input dl_core_pkg::redirect_t redirect_i,
  input logic fix_valid_i,  // align refetches from fix_pc_i
  input logic [31:1] fix_pc_i,
  // fetch buffer
  input logic space_i,  // a free entry
  output logic fire_o,  // request accepted: entry allocated (verification only)
  output logic local_alloc_o,  // error block allocated, not sent
  output logic flush_o,  // discard the buffer at the clock edge
  output logic drop_rsp_o,  // ignore the response of this cycle
  output logic spec_fire_o,  // presented, not flushed: the predictors update if accepted
  output logic [31:1] fetch_pc_o,  // address of the block being fetched
  output logic suppress_o,  // no prediction for this block
  // prediction for the block being fetched
  input logic pred_taken_i,
  input logic [31:1] pred_target_i,
  // fetch port
  output logic fetch_req_valid_o,
  output logic [31:0] fetch_req_addr_o,
  input logic fetch_req_ready_i,
  output logic fetch_kill_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_fetch: invalid configuration");
  end

  localparam logic [31:1] BootDefault = dl_pkg::BootAddrDefault[31:1];

  logic [31:1] pc_q;
  logic [31:1] pc_d;
  logic [31:1] pc_seq;
  logic        boot_q;  // the address follows boot_addr_i until fetch starts or redirect
  logic        started_q;  // fetch_enable_i seen since reset or clear
  logic        stopped_q;  // an error block ends the stream until the next redirect
  logic        kill_q;  // kill cycle
  logic        suppress_q;  // the first block after an align refetch is not predicted
  logic        redirect;
  logic        can_fetch;
  logic        req_valid;  // fetch_req_valid_o, for the unit's own use
  logic [31:3] req_block_q;  // copy of pc_q[31:3] that drives the port

  assign redirect         = redirect_i.valid || fix_valid_i;
  assign flush_o          = clear_i || redirect;

  assign fetch_pc_o       = pc_q;
  assign suppress_o       = suppress_q;
  assign fetch_req_addr_o = {req_block_q, 3'b000};
  assign fetch_kill_o     = kill_q;
  assign drop_rsp_o       = kill_q;

  assign can_fetch        = started_q && !stopped_q && space_i && !hold_i;
  assign req_valid        = can_fetch && pc_q[31];
  assign fire_o           = req_valid && fetch_req_ready_i;
  assign local_alloc_o    = can_fetch && !pc_q[31] && !hold_i;
  assign spec_fire_o      = req_valid && !flush_o;

  // The port's copy: the same request from the port's own registers, one gate with the hold.
  dl_core_late_gate u_req_gate (
    .off_i(hold_i),
    .d_i  (started_q && !stopped_q && space_i && req_block_q[31]),
    .y_o  (fetch_req_valid_o)
  );

  assign pc_seq = {pc_q[31:3] + 29'd1, 2'b00};

  // Next fetch address by priority: clear, redirect, align refetch, boot, prediction; and the
  // suppress flag. Index 1: the request is accepted (if one is presented), 0: it is not.
  typedef struct packed {
    logic [31:1] pc;
    logic        suppress;
  } accept_state_t;

  accept_state_t [1:0] accept_d;
  accept_state_t       accept_next;

  for (genvar k = 0; k < 2; k++) begin : gen_accept_outcome
    logic fire;
    assign fire = (k == 1) && req_valid;

    always_comb begin
      accept_d[k].pc = pc_q;
      if (clear_i) begin
        accept_d[k].pc = boot_addr_i[31:1];
      end else if (redirect_i.valid) begin
        accept_d[k].pc = redirect_i.pc[31:1];
      end else if (fix_valid_i) begin
        accept_d[k].pc = fix_pc_i;
      end else if (boot_q) begin
        accept_d[k].pc = boot_addr_i[31:1];
      end else if (fire) begin
        accept_d[k].pc = pred_taken_i ? pred_target_i : pc_seq;
      end
      if (clear_i) begin
        accept_d[k].suppress = 1'b0;
      end else if (redirect) begin
        accept_d[k].suppress = !redirect_i.valid;
      end else begin
        accept_d[k].suppress = suppress_q && !fire && !local_alloc_o;
      end
    end
  end

  dl_core_late_sel #(
    .T(accept_state_t)
  ) u_accept_sel (
    .sel_i (fetch_req_ready_i),
    .one_i (accept_d[1]),
    .zero_i(accept_d[0]),
    .y_o   (accept_next)
  );
  assign pc_d = accept_next.pc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_block_q <= BootDefault[31:3];
    end else begin
      req_block_q <= pc_d[31:3];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q       <= BootDefault;
      boot_q     <= 1'b1;
      started_q  <= 1'b0;
      stopped_q  <= 1'b0;
      kill_q     <= 1'b1;
      suppress_q <= 1'b0;
    end else if (clear_i) begin
      pc_q       <= pc_d;
      boot_q     <= 1'b1;
      started_q  <= 1'b0;
      stopped_q  <= 1'b0;
      kill_q     <= 1'b1;
      suppress_q <= accept_next.suppress;
    end else begin
      pc_q       <= pc_d;
      boot_q     <= boot_q && !redirect_i.valid && !fetch_enable_i;
      started_q  <= started_q || fetch_enable_i;
      kill_q     <= redirect;
      suppress_q <= accept_next.suppress;
      if (redirect) begin
        stopped_q <= 1'b0;
      end else begin
        stopped_q <= stopped_q || local_alloc_o;
      end
    end
  end

`ifndef SYNTHESIS
  // An unaccepted request keeps its address unless the next cycle is a kill or hold cycle.
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_req_valid_o && !fetch_req_ready_i && !clear_i |=>
      fetch_kill_o || hold_i || (fetch_req_valid_o && $stable(
    fetch_req_addr_o
  )));
  // The port's copies equal the request.
  a_port_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_block_q == pc_q[31:3]) && (fetch_req_valid_o == req_valid));
  // Nothing leaves during hold.
  a_hold_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !fetch_req_valid_o);
  a_one_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fire_o && local_alloc_o));
`endif

endmodule
