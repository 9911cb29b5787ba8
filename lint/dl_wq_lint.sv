// Lint and elaboration wrapper of dl_wq at one shipped configuration.
module dl_wq_lint #(
  parameter  int unsigned     Preset     = 0,
  localparam dl_pkg::dl_cfg_t Cfg        = dl_pkg::dl_cfg_preset(Preset),
  localparam int unsigned     NumRegSrcs = dl_pkg::dl_reg_srcs(Cfg)
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  // register target
  input  logic                                    reg_req_valid_i,
  output logic                                    reg_req_ready_o,
  input  dl_pkg::dl_reg_req_t                     reg_req_i,
  input  logic                                    reg_req_alias_i,
  output logic                                    reg_rsp_valid_o,
  input  logic                                    reg_rsp_ready_i,
  output dl_pkg::dl_reg_rsp_t                     reg_rsp_o,
  // blocking reads
  input  logic                [   NumRegSrcs-1:0] withdraw_i,
  output logic                [   NumRegSrcs-1:0] park_o,
  // push port
  input  logic                                    push_valid_i,
  input  dl_pkg::dl_wq_push_t                     push_i,
  output logic                                    push_ready_o,
  output logic                                    push_rsp_valid_o,
  output logic                                    push_rsp_err_o,
  // events and host interrupt
  output logic                [Cfg.NumQueues-1:0] event_o,
  output logic                                    irq_host_o
);

  dl_wq #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .reg_req_valid_i (reg_req_valid_i),
    .reg_req_ready_o (reg_req_ready_o),
    .reg_req_i       (reg_req_i),
    .reg_req_alias_i (reg_req_alias_i),
    .reg_rsp_valid_o (reg_rsp_valid_o),
    .reg_rsp_ready_i (reg_rsp_ready_i),
    .reg_rsp_o       (reg_rsp_o),
    .withdraw_i      (withdraw_i),
    .park_o          (park_o),
    .push_valid_i    (push_valid_i),
    .push_i          (push_i),
    .push_ready_o    (push_ready_o),
    .push_rsp_valid_o(push_rsp_valid_o),
    .push_rsp_err_o  (push_rsp_err_o),
    .event_o         (event_o),
    .irq_host_o      (irq_host_o)
  );

endmodule
