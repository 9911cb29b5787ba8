// dl_slot_ctrl: control terms of the cluster between its core slots and the units around them.
// - While a main slot's replay log replays (irq_mask_i of dl_recovery), the event unit's
//   interrupts and the debug module's halt request of that slot are masked, so that the
//   replayed stream takes the path of the logged one.
// - A parked blocking read of core slot s is withdrawn while the recovery unit drains the slot's
//   group or an enabled interrupt or debug request of the slot's (logical) core is pending (its
//   wake); the other register-bus requesters never park.
// - The recovery unit sees a main slot asleep while its sleep is up without a wake.
// - A helper's L0 is invalidated in the first cycle its core is independent again (a flop of
//   core_helper_i; it missed its group's fence.i), and every L0 at cluster control's
//   invalidate.
// - A core that the recovery unit holds alone (an outvoted triple member) receives no fetch or
//   data response: its majority runs on, the member is cleared before it runs again.
// Latency: combinational, except the helper flop. No handshake.
module dl_slot_ctrl #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter  type             irq_t      = dl_pkg::dl_irq_t,
  localparam int unsigned     NumCores   = Cfg.NumCores,
  localparam int unsigned     GroupSlots = dl_pkg::dl_group_slots(Cfg),
  localparam int unsigned     NumRegSrcs = dl_pkg::dl_reg_srcs(Cfg)
) (
  // clock and reset
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // replay masks: the event unit's interrupts and the debug module's halt requests per slot
  input  logic [  NumCores-1:0] irq_mask_i,
  input  irq_t [  NumCores-1:0] event_irq_i,
  input  logic [  NumCores-1:0] halt_req_i,
  output irq_t [  NumCores-1:0] slot_irq_o,
  output logic [  NumCores-1:0] slot_halt_req_o,
  // withdraw of parked reads, and the main slots' sleep for the recovery unit
  input  logic [  NumCores-1:0] slot_sleep_i,
  input  logic [  NumCores-1:0] slot_wake_i,
  input  logic [  NumCores-1:0] rec_withdraw_i,
  output logic [NumRegSrcs-1:0] withdraw_o,
  output logic [GroupSlots-1:0] rec_slot_sleep_o,
  // L0 invalidates
  input  logic [  NumCores-1:0] core_helper_i,
  input  logic                  l1_invalidate_i,
  output logic [  NumCores-1:0] helper_inval_o,
  output logic [  NumCores-1:0] l0_inval_o,
  // responses to the cores (after dl_hmr's fan-out) and the recovery unit's hold of one core
  input  logic [  NumCores-1:0] member_hold_i,
  input  logic [  NumCores-1:0] fetch_rsp_valid_i,
  input  logic [  NumCores-1:0] data_rsp_valid_i,
  output logic [  NumCores-1:0] core_fetch_rsp_valid_o,
  output logic [  NumCores-1:0] core_data_rsp_valid_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_slot_ctrl: invalid configuration");
  end
  if (NumRegSrcs < NumCores) begin : gen_src_check
    $fatal(1, "dl_slot_ctrl: every core slot must be a register-bus requester");
  end

  always_comb begin : proc_replay_mask
    for (int unsigned c = 0; c < NumCores; c++) begin
      slot_irq_o[c]      = irq_mask_i[c] ? '0 : event_irq_i[c];
      slot_halt_req_o[c] = halt_req_i[c] && !irq_mask_i[c];
    end
  end

  for (genvar s = 0; s < NumRegSrcs; s++) begin : gen_withdraw
    if (s < NumCores) begin : gen_core
      assign withdraw_o[s] = rec_withdraw_i[s] || slot_wake_i[s];
    end else begin : gen_other
      assign withdraw_o[s] = 1'b0;
    end
  end

  for (genvar g = 0; g < GroupSlots; g++) begin : gen_rec_sleep
    assign rec_slot_sleep_o[g] = slot_sleep_i[g] && !slot_wake_i[g];
  end

  // The helper slots past the group slots sleep for no recovery unit input.
  if (NumCores > GroupSlots) begin : gen_unused_sleep
    logic unused_sleep;
    assign unused_sleep = ^slot_sleep_i[NumCores-1:GroupSlots];
  end

  logic [NumCores-1:0] core_helper_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_helper
    if (!rst_ni) begin
      core_helper_q <= '0;
    end else begin
      core_helper_q <= core_helper_i;
    end
  end

  assign helper_inval_o         = core_helper_q & ~core_helper_i;
  assign l0_inval_o             = helper_inval_o | {NumCores{l1_invalidate_i}};

  assign core_fetch_rsp_valid_o = fetch_rsp_valid_i & ~member_hold_i;
  assign core_data_rsp_valid_o  = data_rsp_valid_i & ~member_hold_i;

endmodule
