// dl_slot_clock: clock-gate enables of the cluster's core slots and cores. Slot side: a slot's
// enable (slot_clock_en_o, taken into the slot's input bundle, which dl_hmr fans out to every
// member of a group) is open while its core is awake and has no parked blocking read, while a
// wake is pending, while the slot's fetch port is busy (a request or kill presented, or the
// response of an accepted request owed: the L0 answers one request at a time, and a gated clock
// would lose it), and in reset and the cycle after it (a flop set by the reset). Core side: a
// core's gate (core_gate_en_o) takes its fanned-out slot enable, opened by its hold and clear, so
// that a sleeping core sees the edges of both.
// Latency: combinational from the inputs, except the fetch-pending and reset flops. No
// handshake.
module dl_slot_clock #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     NumCores   = Cfg.NumCores,
  localparam int unsigned     NumRegSrcs = dl_pkg::dl_reg_srcs(Cfg)
) (
  // clock (ungated core clock) and reset
  input  logic                  clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                  rst_ni,
  // verilator lint_on SYNCASYNCNET
  // slot side: the slot's sleep and wake, the park flags of the blocking register targets
  input  logic [  NumCores-1:0] slot_sleep_i,
  input  logic [  NumCores-1:0] slot_wake_i,
  input  logic [NumRegSrcs-1:0] event_park_i,
  input  logic [NumRegSrcs-1:0] wq_park_i,
  // slot side: the fetch port between the slot and its L0
  input  logic [  NumCores-1:0] fetch_req_valid_i,
  input  logic [  NumCores-1:0] fetch_req_ready_i,
  input  logic [  NumCores-1:0] fetch_kill_i,
  input  logic [  NumCores-1:0] fetch_rsp_valid_i,
  output logic [  NumCores-1:0] slot_clock_en_o,
  // core side: the fanned-out slot enable, the core's hold and clear
  input  logic [  NumCores-1:0] core_clock_en_i,
  input  logic [  NumCores-1:0] core_hold_i,
  input  logic [  NumCores-1:0] core_clear_i,
  output logic [  NumCores-1:0] core_gate_en_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_slot_clock: invalid configuration");
  end
  if (NumRegSrcs < NumCores) begin : gen_src_check
    $fatal(1, "dl_slot_clock: every core slot must be a register-bus requester");
  end

  // Park flags of every blocking target, ORed. A blocking read parked at a register target
  // closes the slot's clock gate like a sleep; a pending wake opens it and withdraws the read.
  logic [NumRegSrcs-1:0] reg_park;
  logic [  NumCores-1:0] fetch_pending_q;
  logic [  NumCores-1:0] fetch_busy;

  assign reg_park = event_park_i | wq_park_i;

  // A slot's fetch port is busy while its core presents a request or a kill, or while the L0
  // owes it the response of an accepted request (the L0 answers one request at a time): a core
  // that goes to sleep or parks keeps fetching until its fetch buffer is full, and a gated
  // clock in such a cycle would lose the acceptance or the response.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_fetch_pending
    if (!rst_ni) begin
      fetch_pending_q <= '0;
    end else begin
      fetch_pending_q <= (fetch_req_valid_i & fetch_req_ready_i)
                       | (fetch_pending_q & ~fetch_rsp_valid_i & ~fetch_kill_i);
    end
  end

  assign fetch_busy = fetch_req_valid_i | fetch_kill_i | fetch_pending_q;

  // The enable is open in reset and in the cycle after it. The reset term comes from a flop of
  // its own: the core reset is the cluster's largest net, and as a data input of the clock
  // gates it would put its whole buffer tree in front of the gates' enable check.
  logic reset_clock_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_reset_clock_run
    if (!rst_ni) begin
      reset_clock_run_q <= 1'b1;
    end else begin
      reset_clock_run_q <= 1'b0;
    end
  end

  for (genvar c = 0; c < NumCores; c++) begin : gen_enable
    assign slot_clock_en_o[c] = (!slot_sleep_i[c] && !reg_park[c]) || slot_wake_i[c]
                             || fetch_busy[c] || reset_clock_run_q;
    // Hold and clear (registered) open the gate too: a sleeping core must see their edges.
    assign core_gate_en_o[c] = core_clock_en_i[c] || core_hold_i[c] || core_clear_i[c];
  end

  // Only the core slots park; the other requesters' flags are not used here.
  if (NumRegSrcs > NumCores) begin : gen_unused_park
    logic unused_park;
    assign unused_park = ^reg_park[NumRegSrcs-1:NumCores];
  end

`ifndef SYNTHESIS
  // The L0 answers only a fetch it accepted and has not answered or killed.
  for (genvar c = 0; c < NumCores; c++) begin : gen_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_rsp_valid_i[c] |-> fetch_pending_q[c])
    else $error("dl_slot_clock: fetch response to slot %0d without a pending fetch", c);
  end
`endif

endmodule
