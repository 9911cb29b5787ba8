// dl_core_frontend_lint: lint and elaboration top of dl_core_frontend at one preset, every port
// on a wrapper port.
module dl_core_frontend_lint #(
  parameter int unsigned Preset = 0
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,  // disable iff counts as a synchronous use
  // verilator lint_on SYNCASYNCNET
  input logic clear_i,
  input logic hold_i,
  input logic fetch_enable_i,
  input logic [31:0] boot_addr_i,
  output logic fetch_req_valid_o,
  output dl_pkg::dl_fetch_req_t fetch_req_o,
  input logic fetch_req_ready_i,
  output logic fetch_kill_o,
  input logic fetch_rsp_valid_i,
  input dl_pkg::dl_fetch_rsp_t fetch_rsp_i,
  output dl_core_pkg::fe_instr_t [1:0] instr_o,
  input logic [1:0] issue_i,
  input logic issue_stall_i,
  input dl_core_pkg::redirect_t redirect_i,
  input dl_core_pkg::bp_update_t bp_update_i
);

  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);

  dl_core_frontend #(
    .Cfg        (Cfg),
    .fetch_req_t(dl_pkg::dl_fetch_req_t),
    .fetch_rsp_t(dl_pkg::dl_fetch_rsp_t)
  ) u_frontend (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear_i),
    .hold_i           (hold_i),
    .fetch_enable_i   (fetch_enable_i),
    .boot_addr_i      (boot_addr_i),
    .fetch_req_valid_o(fetch_req_valid_o),
    .fetch_req_o      (fetch_req_o),
    .fetch_req_ready_i(fetch_req_ready_i),
    .fetch_kill_o     (fetch_kill_o),
    .fetch_rsp_valid_i(fetch_rsp_valid_i),
    .fetch_rsp_i      (fetch_rsp_i),
    .instr_o          (instr_o),
    .issue_i          (issue_i),
    .issue_stall_i    (issue_stall_i),
    .redirect_i       (redirect_i),
    .bp_update_i      (bp_update_i)
  );

endmodule
