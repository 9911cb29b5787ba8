// Lint and elaboration wrapper of dl_cluster_ctrl at one shipped configuration, with the
// cluster's host interrupt sources (dl_pkg's HostIrqHmr .. HostIrqEvent, as in dl_cluster).
module dl_cluster_ctrl_lint #(
  parameter  int unsigned Preset        = 0,
  localparam int unsigned NumIrqSources = dl_pkg::HostIrqEvent + 1
) (
  input  logic                                                                clk_i,
  input  logic                                                                rst_ni,
  input  logic                                                                req_valid_i,
  output logic                                                                req_ready_o,
  input  dl_pkg::dl_reg_req_t                                                 req_i,
  output logic                                                                rsp_valid_o,
  input  logic                                                                rsp_ready_i,
  output dl_pkg::dl_reg_rsp_t                                                 rsp_o,
  output logic                [  dl_pkg::MaxCores-1:0]                        fetch_enable_o,
  output logic                [  dl_pkg::MaxCores-1:0][                 31:0] boot_addr_o,
  output logic                [  dl_pkg::MaxCores-1:0][                  1:0] core_class_o,
  output logic                [                  15:0][dl_pkg::ClassBits-1:0] axqos_class_map_o,
  output logic                [dl_pkg::MaxClasses-1:0][                  7:0] class_weight_o,
  output logic                [                   7:0]                        urgent_limit_o,
  output logic                [                   7:0]                        aging_threshold_o,
  output logic                [                   8:0]                        fabric_upper_bits_o,
  output logic                                                                l1_invalidate_o,
  input  logic                [     NumIrqSources-1:0]                        irq_source_i,
  output logic                                                                irq_host_o
);
  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);

  logic [Cfg.NumCores-1:0]                        fetch_enable;
  logic [Cfg.NumCores-1:0][                 31:0] boot_addr;
  logic [Cfg.NumCores-1:0][dl_pkg::ClassBits-1:0] core_class;

  dl_cluster_ctrl #(
    .Cfg          (Cfg),
    .NumIrqSources(NumIrqSources)
  ) u_dut (
    .clk_i,
    .rst_ni,
    .req_valid_i,
    .req_ready_o,
    .req_i,
    .rsp_valid_o,
    .rsp_ready_i,
    .rsp_o,
    .fetch_enable_o(fetch_enable),
    .boot_addr_o   (boot_addr),
    .core_class_o  (core_class),
    .axqos_class_map_o,
    .class_weight_o,
    .urgent_limit_o,
    .aging_threshold_o,
    .fabric_upper_bits_o,
    .l1_invalidate_o,
    .irq_source_i,
    .irq_host_o
  );

  assign fetch_enable_o = dl_pkg::MaxCores'(fetch_enable);
  assign boot_addr_o    = ($bits(boot_addr_o))'(boot_addr);
  assign core_class_o   = ($bits(core_class_o))'(core_class);
endmodule
