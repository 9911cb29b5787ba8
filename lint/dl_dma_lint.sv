// Lint wrapper of dl_dma: every port on a wrapper port, configuration from Preset. The ports are
// declared in the body, after the port structs that depend on the configuration.
`include "dl_typedef.svh"

module dl_dma_lint #(
  parameter int unsigned Preset = 0
) (
  clk_i,
  rst_ni,
  reg_req_valid_i,
  reg_req_ready_o,
  reg_req_i,
  reg_rsp_valid_o,
  reg_rsp_ready_i,
  reg_rsp_o,
  fabric_upper_bits_i,
  fab_req_o,
  fab_rsp_i,
  spm_req_valid_o,
  spm_req_o,
  spm_gnt_i,
  spm_cancel_o,
  spm_rsp_valid_i,
  spm_rsp_i,
  event_o,
  irq_host_o
);

  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  `DL_CLUSTER_TYPEDEFS(Cfg)

  // clock and reset
  input logic clk_i;
  input logic rst_ni;
  // register target
  input logic reg_req_valid_i;
  output logic reg_req_ready_o;
  input dl_pkg::dl_reg_req_t reg_req_i;
  output logic reg_rsp_valid_o;
  input logic reg_rsp_ready_i;
  output dl_pkg::dl_reg_rsp_t reg_rsp_o;
  // fabric burst sources
  input logic [Cfg.AxiAddrBits-32:0] fabric_upper_bits_i;
  output dl_src_req_t [Cfg.DmaChannels-1:0] fab_req_o;
  input dl_src_resp_t [Cfg.DmaChannels-1:0] fab_rsp_i;
  // scratchpad DMA word ports
  output logic [Cfg.DmaWordPorts-1:0] spm_req_valid_o;
  output dl_pkg::dl_spm_req_t [Cfg.DmaWordPorts-1:0] spm_req_o;
  input logic [Cfg.DmaWordPorts-1:0] spm_gnt_i;
  output logic [Cfg.DmaWordPorts-1:0] spm_cancel_o;
  input logic [Cfg.DmaWordPorts-1:0] spm_rsp_valid_i;
  input dl_pkg::dl_spm_rsp_t [Cfg.DmaWordPorts-1:0] spm_rsp_i;
  // events and host interrupt
  output logic [Cfg.DmaChannels-1:0] event_o;
  output logic irq_host_o;

  dl_dma #(
    .Cfg       (Cfg),
    .src_req_t (dl_src_req_t),
    .src_resp_t(dl_src_resp_t)
  ) u_dut (
    .clk_i,
    .rst_ni,
    .reg_req_valid_i,
    .reg_req_ready_o,
    .reg_req_i,
    .reg_rsp_valid_o,
    .reg_rsp_ready_i,
    .reg_rsp_o,
    .fabric_upper_bits_i,
    .fab_req_o,
    .fab_rsp_i,
    .spm_req_valid_o,
    .spm_req_o,
    .spm_gnt_i,
    .spm_cancel_o,
    .spm_rsp_valid_i,
    .spm_rsp_i,
    .event_o,
    .irq_host_o
  );
endmodule
