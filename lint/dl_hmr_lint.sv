// Lint and elaboration wrapper of dl_hmr at one shipped configuration.
module dl_hmr_lint #(
  parameter  int unsigned     Preset     = 0,
  localparam dl_pkg::dl_cfg_t Cfg        = dl_pkg::dl_cfg_preset(Preset),
  localparam int unsigned     NumCores   = Cfg.NumCores,
  localparam int unsigned     GroupSlots = dl_pkg::dl_group_slots(Cfg)
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  // core side
  input  dl_hmr_pkg::core_out_t    [  NumCores-1:0] core_out_i,
  output dl_hmr_pkg::core_in_t     [  NumCores-1:0] core_in_o,
  output logic                     [  NumCores-1:0] core_hold_o,
  output logic                     [  NumCores-1:0] core_clear_o,
  // slot side
  output dl_hmr_pkg::core_out_t    [  NumCores-1:0] slot_out_o,
  input  dl_hmr_pkg::core_in_t     [  NumCores-1:0] slot_in_i,
  // register target
  input  logic                                      reg_req_valid_i,
  output logic                                      reg_req_ready_o,
  input  dl_pkg::dl_reg_req_t                       reg_req_i,
  output logic                                      reg_rsp_valid_o,
  input  logic                                      reg_rsp_ready_i,
  output dl_pkg::dl_reg_rsp_t                       reg_rsp_o,
  // group state
  output dl_hmr_pkg::hmr_mode_e    [GroupSlots-1:0] group_mode_o,
  output logic                     [  NumCores-1:0] core_helper_o,
  output logic                     [  NumCores-1:0] resv_clear_o,
  output logic                     [GroupSlots-1:0] group_mismatch_o,
  output logic                     [  NumCores-1:0] core_mismatch_o,
  output logic                     [GroupSlots-1:0] group_nomajority_o,
  // split-lock
  output logic                     [  NumCores-1:0] helper_irq_o,
  output logic                     [GroupSlots-1:0] group_event_o,
  output logic                     [GroupSlots-1:0] sync_req_o,
  output logic                     [  NumCores-1:0] sp_write_o,
  output logic                     [  NumCores-1:0] sp_write_zero_o,
  // recovery unit
  input  logic                     [GroupSlots-1:0] rec_hold_i,
  input  logic                     [GroupSlots-1:0] rec_clear_i,
  input  logic                     [  NumCores-1:0] rec_member_hold_i,
  input  logic                     [GroupSlots-1:0] rec_busy_i,
  input  logic                     [GroupSlots-1:0] rec_held_i,
  input  logic                     [GroupSlots-1:0] sync_fail_i,
  input  logic                     [GroupSlots-1:0] group_release_i,
  input  logic                     [GroupSlots-1:0] rec_event_valid_i,
  input  dl_hmr_pkg::fault_event_t [GroupSlots-1:0] rec_event_i,
  // fault reporting
  output logic                     [GroupSlots-1:0] fault_valid_o,
  output dl_pkg::dl_fault_e        [GroupSlots-1:0] fault_code_o,
  output logic                                      irq_host_o
);

  dl_hmr #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i,
    .rst_ni,
    .core_out_i,
    .core_in_o,
    .core_hold_o,
    .core_clear_o,
    .slot_out_o,
    .slot_in_i,
    .reg_req_valid_i,
    .reg_req_ready_o,
    .reg_req_i,
    .reg_rsp_valid_o,
    .reg_rsp_ready_i,
    .reg_rsp_o,
    .group_mode_o,
    .core_helper_o,
    .resv_clear_o,
    .group_mismatch_o,
    .core_mismatch_o,
    .group_nomajority_o,
    .helper_irq_o,
    .group_event_o,
    .sync_req_o,
    .sp_write_o,
    .sp_write_zero_o,
    .rec_hold_i,
    .rec_clear_i,
    .rec_member_hold_i,
    .rec_busy_i,
    .rec_held_i,
    .sync_fail_i,
    .group_release_i,
    .rec_event_valid_i,
    .rec_event_i,
    .fault_valid_o,
    .fault_code_o,
    .irq_host_o
  );
endmodule
