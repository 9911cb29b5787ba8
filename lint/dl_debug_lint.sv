// Lint wrapper of dl_debug and dl_debug_spm_merge: every port on a wrapper port, configuration
// from Preset, APB structs from DL_CLUSTER_TYPEDEFS. Non-ANSI ports, so that the structs are
// declared first.
`include "dl_typedef.svh"

module dl_debug_lint #(
  parameter  int unsigned     Preset   = 0,
  localparam dl_pkg::dl_cfg_t Cfg      = dl_pkg::dl_cfg_preset(Preset),
  localparam int unsigned     NumCores = Cfg.NumCores
) (
  clk_fabric_i,
  rst_fabric_ni,
  apb_req_i,
  apb_resp_o,
  clk_i,
  rst_ni,
  core_helper_i,
  core_held_i,
  halted_i,
  halt_req_o,
  resume_req_o,
  dbg_reg_req_valid_o,
  dbg_reg_req_o,
  dbg_reg_req_ready_i,
  dbg_reg_rsp_valid_i,
  dbg_reg_rsp_i,
  lane_req_valid_i,
  lane_req_i,
  lane_gnt_o,
  lane_cancel_i,
  lane_rsp_valid_o,
  lane_rsp_o,
  spm_req_valid_o,
  spm_req_o,
  spm_gnt_i,
  spm_cancel_o,
  spm_rsp_valid_i,
  spm_rsp_i,
  reg_req_valid_o,
  reg_req_o,
  reg_req_page_o,
  reg_req_ready_i,
  reg_rsp_valid_i,
  reg_rsp_i,
  fab_req_valid_o,
  fab_req_o,
  fab_gnt_i,
  fab_rsp_valid_i,
  fab_rsp_i
);

  `DL_CLUSTER_TYPEDEFS(Cfg)

  input logic clk_fabric_i;
  input logic rst_fabric_ni;
  input dl_apb_req_t apb_req_i;
  output dl_apb_resp_t apb_resp_o;
  input logic clk_i;
  input logic rst_ni;
  input logic [NumCores-1:0] core_helper_i;
  input logic [NumCores-1:0] core_held_i;
  input logic [NumCores-1:0] halted_i;
  output logic [NumCores-1:0] halt_req_o;
  output logic [NumCores-1:0] resume_req_o;
  output logic [NumCores-1:0] dbg_reg_req_valid_o;
  output dl_pkg::dl_dbg_reg_req_t [NumCores-1:0] dbg_reg_req_o;
  input logic [NumCores-1:0] dbg_reg_req_ready_i;
  input logic [NumCores-1:0] dbg_reg_rsp_valid_i;
  input dl_pkg::dl_dbg_reg_rsp_t [NumCores-1:0] dbg_reg_rsp_i;
  input logic lane_req_valid_i;
  input dl_pkg::dl_spm_req_t lane_req_i;
  output logic lane_gnt_o;
  input logic lane_cancel_i;
  output logic lane_rsp_valid_o;
  output dl_pkg::dl_spm_rsp_t lane_rsp_o;
  output logic spm_req_valid_o;
  output dl_pkg::dl_spm_req_t spm_req_o;
  input logic spm_gnt_i;
  output logic spm_cancel_o;
  input logic spm_rsp_valid_i;
  input dl_pkg::dl_spm_rsp_t spm_rsp_i;
  output logic reg_req_valid_o;
  output dl_pkg::dl_reg_req_t reg_req_o;
  output logic [7:0] reg_req_page_o;
  input logic reg_req_ready_i;
  input logic reg_rsp_valid_i;
  input dl_pkg::dl_reg_rsp_t reg_rsp_i;
  output logic fab_req_valid_o;
  output dl_pkg::dl_data_req_t fab_req_o;
  input logic fab_gnt_i;
  input logic fab_rsp_valid_i;
  input dl_pkg::dl_data_rsp_t fab_rsp_i;

  logic                dbg_spm_req_valid;
  dl_pkg::dl_spm_req_t dbg_spm_req;
  logic                dbg_spm_gnt;
  logic                dbg_spm_rsp_valid;
  dl_pkg::dl_spm_rsp_t dbg_spm_rsp;

  dl_debug #(
    .Cfg       (Cfg),
    .apb_req_t (dl_apb_req_t),
    .apb_resp_t(dl_apb_resp_t)
  ) u_dut (
    .clk_fabric_i,
    .rst_fabric_ni,
    .apb_req_i,
    .apb_resp_o,
    .clk_i,
    .rst_ni,
    .core_helper_i,
    .core_held_i,
    .halted_i,
    .halt_req_o,
    .resume_req_o,
    .dbg_reg_req_valid_o,
    .dbg_reg_req_o,
    .dbg_reg_req_ready_i,
    .dbg_reg_rsp_valid_i,
    .dbg_reg_rsp_i,
    .spm_req_valid_o(dbg_spm_req_valid),
    .spm_req_o      (dbg_spm_req),
    .spm_gnt_i      (dbg_spm_gnt),
    .spm_rsp_valid_i(dbg_spm_rsp_valid),
    .spm_rsp_i      (dbg_spm_rsp),
    .reg_req_valid_o,
    .reg_req_o,
    .reg_req_page_o,
    .reg_req_ready_i,
    .reg_rsp_valid_i,
    .reg_rsp_i,
    .fab_req_valid_o,
    .fab_req_o,
    .fab_gnt_i,
    .fab_rsp_valid_i,
    .fab_rsp_i
  );

  dl_debug_spm_merge u_merge (
    .clk_i,
    .rst_ni,
    .lane_req_valid_i,
    .lane_req_i,
    .lane_gnt_o,
    .lane_cancel_i,
    .lane_rsp_valid_o,
    .lane_rsp_o,
    .dbg_req_valid_i(dbg_spm_req_valid),
    .dbg_req_i      (dbg_spm_req),
    .dbg_gnt_o      (dbg_spm_gnt),
    .dbg_rsp_valid_o(dbg_spm_rsp_valid),
    .dbg_rsp_o      (dbg_spm_rsp),
    .spm_req_valid_o,
    .spm_req_o,
    .spm_gnt_i,
    .spm_cancel_o,
    .spm_rsp_valid_i,
    .spm_rsp_i
  );

endmodule
