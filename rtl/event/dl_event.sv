// dl_event: event unit and interrupt controller of the cluster.
// Two register targets: page PageEvent (dl_event_page: barriers, event buffers and masks,
// blocking arrive-and-wait and wait-for-event reads with park and withdraw, timer and software
// interrupts) and page PageIrqCtrl (dl_event_plic: 64-line interrupt controller with eight
// priority levels, per-target enables and thresholds, claim and complete, pipelined search);
// the alias page reaches both with the requester's own registers (alias flag and src).
// Core interrupts irq_o[s] of core slot s, every field a flop: software (msip), timer,
// external (controller target s), platform bits helper, recovery (registered one cycle) and
// event (buffer AND mask not zero). Targets are logical cores; a helper's outputs keep their
// state while its group exists and its parked read is withdrawn (core_helper_i). irq_host_o:
// the host's event buffer AND mask is not zero (registered).
// Handshakes: both target ports request valid/ready and response valid/ready (the event page
// answers requesters in any order, the controller in order); park_o / withdraw_i per the
// blocking-read protocol of the unit interfaces document.
// Latency: request accepted in a, executed in a + 1, immediate response in a + 2; irq_i to
// irq_o.external three cycles; helper and recovery interrupts one cycle; event pulse to
// irq_o.platform event bit two cycles. Microarchitecture: the event unit document.
module dl_event #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter  type             reg_req_t  = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t  = dl_pkg::dl_reg_rsp_t,
  parameter  type             irq_t      = dl_pkg::dl_irq_t,
  localparam int unsigned     NumCores   = Cfg.NumCores,
  localparam int unsigned     NumSrcs    = dl_pkg::dl_reg_srcs(Cfg),
  localparam int unsigned     GroupSlots = dl_pkg::dl_group_slots(Cfg)
) (
  // clock and reset
  input  logic                           clk_i,
  input  logic                           rst_ni,
  // register target, page PageEvent
  input  logic                           ev_req_valid_i,
  output logic                           ev_req_ready_o,
  input  reg_req_t                       ev_req_i,
  input  logic                           ev_req_alias_i,
  output logic                           ev_rsp_valid_o,
  input  logic                           ev_rsp_ready_i,
  output reg_rsp_t                       ev_rsp_o,
  // register target, page PageIrqCtrl
  input  logic                           ic_req_valid_i,
  output logic                           ic_req_ready_o,
  input  reg_req_t                       ic_req_i,
  input  logic                           ic_req_alias_i,
  output logic                           ic_rsp_valid_o,
  input  logic                           ic_rsp_ready_i,
  output reg_rsp_t                       ic_rsp_o,
  // blocking reads
  output logic     [        NumSrcs-1:0] park_o,
  input  logic     [        NumSrcs-1:0] withdraw_i,
  // group state
  input  logic     [       NumCores-1:0] core_helper_i,
  // interrupt sources
  input  logic     [Cfg.NumIrqLines-1:0] irq_i,
  input  logic     [       NumCores-1:0] helper_irq_i,
  input  logic     [       NumCores-1:0] sw_recovery_irq_i,
  // event lines (one-cycle pulses)
  input  logic     [Cfg.DmaChannels-1:0] dma_event_i,
  input  logic     [  Cfg.NumQueues-1:0] wq_event_i,
  input  logic     [     GroupSlots-1:0] group_event_i,
  // interrupts of the core slots
  output irq_t     [       NumCores-1:0] irq_o,
  // interrupt to the host (cluster control source HostIrqEvent)
  output logic                           irq_host_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_event: invalid configuration");
  end
  if ($bits(irq_t) != $bits(dl_pkg::dl_irq_t)) begin : gen_type_check
    $fatal(1, "dl_event: irq_t must have the fields of dl_pkg::dl_irq_t");
  end
  if (($bits(
      reg_req_t
    ) != $bits(
      dl_pkg::dl_reg_req_t
    )) || ($bits(
      reg_rsp_t
    ) != $bits(
      dl_pkg::dl_reg_rsp_t
    ))) begin : gen_reg_type_check
    $fatal(1, "dl_event: reg_req_t and reg_rsp_t must be the register-bus structs of dl_pkg");
  end
  if ((Cfg.NumIrqLines != dl_event_pkg::NumLines)
      || (Cfg.NumIrqPrio != (1 << dl_event_pkg::PrioBits))) begin : gen_irq_check
    $fatal(1, "dl_event: built for 64 interrupt lines and eight priority levels");
  end

  // ---------------------------------------------------------------------------------------------
  // Page PageEvent
  // ---------------------------------------------------------------------------------------------

  logic [NumCores-1:0] msip;
  logic [NumCores-1:0] timer_irq;
  logic [NumCores-1:0] event_irq;

  dl_event_page #(
    .Cfg  (Cfg),
    .req_t(reg_req_t),
    .rsp_t(reg_rsp_t)
  ) u_page (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (ev_req_valid_i),
    .req_ready_o  (ev_req_ready_o),
    .req_i        (ev_req_i),
    .req_alias_i  (ev_req_alias_i),
    .rsp_valid_o  (ev_rsp_valid_o),
    .rsp_ready_i  (ev_rsp_ready_i),
    .rsp_o        (ev_rsp_o),
    .park_o       (park_o),
    .withdraw_i   (withdraw_i),
    .core_helper_i(core_helper_i),
    .dma_event_i  (dma_event_i),
    .wq_event_i   (wq_event_i),
    .group_event_i(group_event_i),
    .msip_o       (msip),
    .timer_irq_o  (timer_irq),
    .event_irq_o  (event_irq),
    .irq_host_o   (irq_host_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Page PageIrqCtrl
  // ---------------------------------------------------------------------------------------------

  logic [NumCores-1:0] external;

  dl_event_plic #(
    .Cfg  (Cfg),
    .req_t(reg_req_t),
    .rsp_t(reg_rsp_t)
  ) u_plic (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(ic_req_valid_i),
    .req_ready_o(ic_req_ready_o),
    .req_i      (ic_req_i),
    .req_alias_i(ic_req_alias_i),
    .rsp_valid_o(ic_rsp_valid_o),
    .rsp_ready_i(ic_rsp_ready_i),
    .rsp_o      (ic_rsp_o),
    .irq_i      (irq_i),
    .external_o (external)
  );

  // ---------------------------------------------------------------------------------------------
  // Core interrupts: every field a flop (the core's interrupt inputs start long paths)
  // ---------------------------------------------------------------------------------------------

  logic [NumCores-1:0] helper_irq_q;
  logic [NumCores-1:0] sw_recovery_irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_platform_irq
    if (!rst_ni) begin
      helper_irq_q      <= '0;
      sw_recovery_irq_q <= '0;
    end else begin
      helper_irq_q      <= helper_irq_i;
      sw_recovery_irq_q <= sw_recovery_irq_i;
    end
  end

  always_comb begin : proc_irq
    for (int unsigned s = 0; s < NumCores; s++) begin
      dl_pkg::dl_irq_t irq;
      irq                                   = '0;
      irq.software                          = msip[s];
      irq.timer                             = timer_irq[s];
      irq.external                          = external[s];
      irq.platform[dl_pkg::IrqPlatHelper]   = helper_irq_q[s];
      irq.platform[dl_pkg::IrqPlatRecovery] = sw_recovery_irq_q[s];
      irq.platform[dl_pkg::IrqPlatEvent]    = event_irq[s];
      irq_o[s]                              = irq_t'(irq);
    end
  end

`ifndef SYNTHESIS
  // Only core slots park.
  if (NumSrcs > NumCores) begin : gen_park_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) park_o[NumSrcs-1:NumCores] == '0)
    else $error("dl_event: park flag of a requester that is not a core slot");
  end
  // The interrupt outputs are known out of reset.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(irq_o))
  else $error("dl_event: interrupt output unknown");
`endif

endmodule
