// Lint wrapper of dl_fabric_slv: every port on a wrapper port, configuration from Preset, AXI
// structs from DL_CLUSTER_TYPEDEFS. Non-ANSI ports, so that the structs are declared first.
`include "dl_typedef.svh"

module dl_fabric_slv_lint #(
  parameter  int unsigned     Preset = 0,
  localparam dl_pkg::dl_cfg_t Cfg    = dl_pkg::dl_cfg_preset(Preset)
) (
  clk_fabric_i,
  rst_fabric_ni,
  slv_req_i,
  slv_resp_o,
  clk_i,
  rst_ni,
  axqos_class_map_i,
  lane_req_valid_o,
  lane_req_o,
  lane_gnt_i,
  lane_cancel_o,
  lane_rsp_valid_i,
  lane_rsp_i,
  reg_req_valid_o,
  reg_req_o,
  reg_req_page_o,
  reg_req_ready_i,
  reg_rsp_valid_i,
  reg_rsp_i,
  wq_push_valid_o,
  wq_push_o,
  wq_push_ready_i,
  wq_push_rsp_valid_i,
  wq_push_rsp_err_i
);

  `DL_CLUSTER_TYPEDEFS(Cfg)

  input logic clk_fabric_i;
  input logic rst_fabric_ni;
  input dl_slv_req_t slv_req_i;
  output dl_slv_resp_t slv_resp_o;
  input logic clk_i;
  input logic rst_ni;
  input logic [15:0][dl_pkg::ClassBits-1:0] axqos_class_map_i;
  output logic [1:0] lane_req_valid_o;
  output dl_pkg::dl_spm_req_t [1:0] lane_req_o;
  input logic [1:0] lane_gnt_i;
  output logic [1:0] lane_cancel_o;
  input logic [1:0] lane_rsp_valid_i;
  input dl_pkg::dl_spm_rsp_t [1:0] lane_rsp_i;
  output logic reg_req_valid_o;
  output dl_pkg::dl_reg_req_t reg_req_o;
  output logic [7:0] reg_req_page_o;
  input logic reg_req_ready_i;
  input logic reg_rsp_valid_i;
  input dl_pkg::dl_reg_rsp_t reg_rsp_i;
  output logic wq_push_valid_o;
  output dl_pkg::dl_wq_push_t wq_push_o;
  input logic wq_push_ready_i;
  input logic wq_push_rsp_valid_i;
  input logic wq_push_rsp_err_i;

  dl_fabric_slv #(
    .Cfg          (Cfg),
    .aw_chan_t    (dl_slv_aw_chan_t),
    .w_chan_t     (dl_slv_w_chan_t),
    .b_chan_t     (dl_slv_b_chan_t),
    .ar_chan_t    (dl_slv_ar_chan_t),
    .r_chan_t     (dl_slv_r_chan_t),
    .slv_req_t    (dl_slv_req_t),
    .slv_resp_t   (dl_slv_resp_t),
    .WqPushPresent(1'b1)
  ) u_dut (
    .clk_fabric_i       (clk_fabric_i),
    .rst_fabric_ni      (rst_fabric_ni),
    .slv_req_i          (slv_req_i),
    .slv_resp_o         (slv_resp_o),
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .axqos_class_map_i  (axqos_class_map_i),
    .lane_req_valid_o   (lane_req_valid_o),
    .lane_req_o         (lane_req_o),
    .lane_gnt_i         (lane_gnt_i),
    .lane_cancel_o      (lane_cancel_o),
    .lane_rsp_valid_i   (lane_rsp_valid_i),
    .lane_rsp_i         (lane_rsp_i),
    .reg_req_valid_o    (reg_req_valid_o),
    .reg_req_o          (reg_req_o),
    .reg_req_page_o     (reg_req_page_o),
    .reg_req_ready_i    (reg_req_ready_i),
    .reg_rsp_valid_i    (reg_rsp_valid_i),
    .reg_rsp_i          (reg_rsp_i),
    .wq_push_valid_o    (wq_push_valid_o),
    .wq_push_o          (wq_push_o),
    .wq_push_ready_i    (wq_push_ready_i),
    .wq_push_rsp_valid_i(wq_push_rsp_valid_i),
    .wq_push_rsp_err_i  (wq_push_rsp_err_i)
  );

endmodule
