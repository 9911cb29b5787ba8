// Lint and elaboration wrapper of dl_event at one shipped configuration.
module dl_event_lint #(
  parameter  int unsigned     Preset     = 0,
  localparam dl_pkg::dl_cfg_t Cfg        = dl_pkg::dl_cfg_preset(Preset),
  localparam int unsigned     NumCores   = Cfg.NumCores,
  localparam int unsigned     NumSrcs    = dl_pkg::dl_reg_srcs(Cfg),
  localparam int unsigned     GroupSlots = dl_pkg::dl_group_slots(Cfg)
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  // page PageEvent
  input  logic                                      ev_req_valid_i,
  output logic                                      ev_req_ready_o,
  input  dl_pkg::dl_reg_req_t                       ev_req_i,
  input  logic                                      ev_req_alias_i,
  output logic                                      ev_rsp_valid_o,
  input  logic                                      ev_rsp_ready_i,
  output dl_pkg::dl_reg_rsp_t                       ev_rsp_o,
  // page PageIrqCtrl
  input  logic                                      ic_req_valid_i,
  output logic                                      ic_req_ready_o,
  input  dl_pkg::dl_reg_req_t                       ic_req_i,
  input  logic                                      ic_req_alias_i,
  output logic                                      ic_rsp_valid_o,
  input  logic                                      ic_rsp_ready_i,
  output dl_pkg::dl_reg_rsp_t                       ic_rsp_o,
  // blocking reads
  output logic                [        NumSrcs-1:0] park_o,
  input  logic                [        NumSrcs-1:0] withdraw_i,
  // group state, sources, event lines
  input  logic                [       NumCores-1:0] core_helper_i,
  input  logic                [Cfg.NumIrqLines-1:0] irq_i,
  input  logic                [       NumCores-1:0] helper_irq_i,
  input  logic                [       NumCores-1:0] sw_recovery_irq_i,
  input  logic                [Cfg.DmaChannels-1:0] dma_event_i,
  input  logic                [  Cfg.NumQueues-1:0] wq_event_i,
  input  logic                [     GroupSlots-1:0] group_event_i,
  // core interrupts
  output dl_pkg::dl_irq_t     [       NumCores-1:0] irq_o,
  output logic                                      irq_host_o
);

  dl_event #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i,
    .rst_ni,
    .ev_req_valid_i,
    .ev_req_ready_o,
    .ev_req_i,
    .ev_req_alias_i,
    .ev_rsp_valid_o,
    .ev_rsp_ready_i,
    .ev_rsp_o,
    .ic_req_valid_i,
    .ic_req_ready_o,
    .ic_req_i,
    .ic_req_alias_i,
    .ic_rsp_valid_o,
    .ic_rsp_ready_i,
    .ic_rsp_o,
    .park_o,
    .withdraw_i,
    .core_helper_i,
    .irq_i,
    .helper_irq_i,
    .sw_recovery_irq_i,
    .dma_event_i,
    .wq_event_i,
    .group_event_i,
    .irq_o,
    .irq_host_o
  );
endmodule
