// dl_cluster: the Dunlin-CC cluster top level. Per core a dl_core (its clock gated while its
// logical core sleeps or has a parked blocking read); dl_hmr between every core and its core
// slot (dl_l0, dl_data_router, clock-gate enable, hart ID, boot address, fetch enable); shared
// dl_l1, dl_spm, dl_periph_xbar, dl_cluster_ctrl, dl_event (core interrupts, barriers, events,
// interrupt controller), dl_dma and dl_fabric (AXI master and slave halves with their clock
// crossings).
// Clocks: clk_core_i for everything except the port front-ends, clk_fabric_i for the AXI and
// APB ports; one reset synchronizer per domain (test_mode_i bypasses them and forces the core
// clock gates on). irq_i enters through two-flop synchronizers. fault_* come from dl_hmr's
// flops; irq_host_o from cluster control's, whose sources are the host interrupts of dl_hmr,
// dl_recovery, dl_wq, dl_dma and dl_event. dl_recovery (page PageRecovery) restores the cores,
// releases recovered groups and interposes its replay log on the data port of every main slot
// (slots 0 .. NumCores/2 - 1). dl_wq takes pushes from the slave port and pops from the
// register bus; its park flags gate the clocks of cores that wait for work. dl_debug answers
// the APB port, drives the slots' debug ports and reaches memory through the scratchpad merge
// ahead of slave lane 0, the register bus and the fabric's debug word source.
// Latency and handshakes are those of the units; the top adds no logic on any path between
// them except the slot's clock-gate enable and the withdraw of blocking reads. Microarchitecture:
// the top-level document.
`include "dl_typedef.svh"

module dl_cluster #(
  parameter  dl_pkg::dl_cfg_t Cfg            = dl_pkg::DlCfgFlowOffload,
  parameter  type             axi_slv_req_t  = logic,
  parameter  type             axi_slv_resp_t = logic,
  parameter  type             axi_mst_req_t  = logic,
  parameter  type             axi_mst_resp_t = logic,
  parameter  type             apb_req_t      = logic,
  parameter  type             apb_resp_t     = logic,
  localparam int unsigned     NumGroupSlots  = dl_pkg::dl_group_slots(Cfg)
) (
  // clocks, reset, scan test mode
  input  logic                                    clk_core_i,
  input  logic                                    clk_fabric_i,
  input  logic                                    rst_ni,
  input  logic                                    test_mode_i,
  // AXI4 slave port (clk_fabric)
  input  axi_slv_req_t                            slv_req_i,
  output axi_slv_resp_t                           slv_resp_o,
  // AXI4 master port (clk_fabric)
  output axi_mst_req_t                            mst_req_o,
  input  axi_mst_resp_t                           mst_resp_i,
  // APB4 debug port (clk_fabric)
  input  apb_req_t                                apb_req_i,
  output apb_resp_t                               apb_resp_o,
  // external interrupt lines, level-sensitive, asynchronous
  input  logic              [Cfg.NumIrqLines-1:0] irq_i,
  // fault report per group slot (clk_core, registered)
  output logic              [  NumGroupSlots-1:0] fault_valid_o,
  output dl_pkg::dl_fault_e [  NumGroupSlots-1:0] fault_code_o,
  // interrupt to the host (clk_core, registered)
  output logic                                    irq_host_o
);

  `DL_CLUSTER_TYPEDEFS(Cfg)

  import dl_pkg::*;

  if (!dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_cluster: invalid configuration");
  end
  if (($bits(
      axi_slv_req_t
    ) != $bits(
      dl_slv_req_t
    )) || ($bits(
      axi_slv_resp_t
    ) != $bits(
      dl_slv_resp_t
    )) || ($bits(
      axi_mst_req_t
    ) != $bits(
      dl_mst_req_t
    )) || ($bits(
      axi_mst_resp_t
    ) != $bits(
      dl_mst_resp_t
    )) || ($bits(
      apb_req_t
    ) != $bits(
      dl_apb_req_t
    )) || ($bits(
      apb_resp_t
    ) != $bits(
      dl_apb_resp_t
    ))) begin : gen_type_check
    $fatal(1, "dl_cluster: port structs must be those of DL_CLUSTER_TYPEDEFS(Cfg)");
  end

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumSpmPorts = dl_spm_ports(Cfg);
  localparam int unsigned SpmDma0 = NumCores;  // first DMA word port of the scratchpad
  localparam int unsigned SpmLane0 = NumCores + Cfg.DmaWordPorts;  // slave lane 0, then lane 1
  localparam int unsigned NumRegSrcs = dl_reg_srcs(Cfg);
  localparam int unsigned RegSrcSlave = NumCores;  // slave-port register path
  localparam int unsigned RegSrcReserved = NumCores + 1;  // second slave index, unused
  localparam int unsigned RegSrcDebug = NumCores + 2;  // debug module
  localparam int unsigned NumPages = 16;
  localparam int unsigned PageIdxBits = $bits(dl_page_e);
  localparam int unsigned TgtBits = $clog2(NumPages);
  // Indices of the register targets that exist.
  localparam logic [TgtBits-1:0] TgtCtrl = TgtBits'(PageClusterCtrl);
  localparam logic [TgtBits-1:0] TgtHmr = TgtBits'(PageHmr);
  localparam logic [TgtBits-1:0] TgtWq = TgtBits'(PageWq);
  localparam logic [TgtBits-1:0] TgtFabric = TgtBits'(PageFabric);
  localparam logic [TgtBits-1:0] TgtSpm = TgtBits'(PageSpm);
  localparam logic [TgtBits-1:0] TgtRecovery = TgtBits'(PageRecovery);
  localparam logic [TgtBits-1:0] TgtEvent = TgtBits'(PageEvent);
  localparam logic [TgtBits-1:0] TgtIrqCtrl = TgtBits'(PageIrqCtrl);
  localparam logic [TgtBits-1:0] TgtDma = TgtBits'(PageDma);
  localparam int unsigned UpperBits = Cfg.AxiAddrBits - 31;
  // Register pages with a target: cluster control, redundancy unit, fabric regulators,
  // scratchpad counters, work queues, recovery, event unit, interrupt controller, DMA.
  localparam logic [NumPages-1:0] PagePresent = (NumPages'(1) << TgtCtrl)
                                              | (NumPages'(1) << TgtHmr)
                                              | (NumPages'(1) << TgtWq)
                                              | (NumPages'(1) << TgtFabric)
                                              | (NumPages'(1) << TgtSpm)
                                              | (NumPages'(1) << TgtRecovery)
                                              | (NumPages'(1) << TgtEvent)
                                              | (NumPages'(1) << TgtIrqCtrl)
                                              | (NumPages'(1) << TgtDma);
  // Host interrupt sources of cluster control (IRQ_STATUS bits): dl_pkg's HostIrqHmr ..
  // HostIrqEvent, numbered from 0 without a gap, so that cluster control holds a status and an
  // enable flop for these bits only.
  localparam int unsigned NumIrqSources = HostIrqEvent + 1;

  // ---------------------------------------------------------------------------------------------
  // Resets: one synchronizer per domain (asynchronous assert, synchronous deassert)
  // ---------------------------------------------------------------------------------------------

  logic rst_core_n;
  logic rst_fabric_n;

  dl_rst_sync u_rst_sync_core (
    .clk_i      (clk_core_i),
    .rst_ni     (rst_ni),
    .test_mode_i(test_mode_i),
    .rst_no     (rst_core_n)
  );

  dl_rst_sync u_rst_sync_fabric (
    .clk_i      (clk_fabric_i),
    .rst_ni     (rst_ni),
    .test_mode_i(test_mode_i),
    .rst_no     (rst_fabric_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt lines: two-flop synchronizers into clk_core
  // ---------------------------------------------------------------------------------------------

  // The synchronized lines feed the event unit's interrupt controller.
  logic [Cfg.NumIrqLines-1:0] irq_sync;

  for (genvar l = 0; l < Cfg.NumIrqLines; l++) begin : gen_irq_sync
    dl_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
    ) u_irq_sync (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_n),
      .d_i   (irq_i[l]),
      .q_o   (irq_sync[l])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Signals of the event unit and interrupt controller
  // ---------------------------------------------------------------------------------------------

  // Core interrupts, fetch-port state of the slot clock enables, interrupt and event sources of
  // the other units, host interrupt source (park and withdraw: with the work queues' signals).
  dl_irq_t                   [       NumCores-1:0]                  event_irq;
  logic                      [       NumCores-1:0]                  core_clock_en;
  logic                      [       NumCores-1:0]                  fan_fetch_rsp_valid;
  logic                      [       NumCores-1:0]                  fan_data_rsp_valid;
  logic                      [       NumCores-1:0]                  l0_inval;
  logic                      [Cfg.DmaChannels-1:0]                  dma_event;
  logic                                                             event_irq_host;

  // ---------------------------------------------------------------------------------------------
  // Signals between the units
  // ---------------------------------------------------------------------------------------------

  // cluster control outputs
  logic                      [       NumCores-1:0]                  ctrl_fetch_enable;
  logic                      [       NumCores-1:0][           31:0] ctrl_boot_addr;
  logic                      [       NumCores-1:0][  ClassBits-1:0] ctrl_core_class;
  logic                      [               15:0][  ClassBits-1:0] ctrl_axqos_class_map;
  logic                      [     MaxClasses-1:0][            7:0] ctrl_class_weight;
  logic                      [                7:0]                  ctrl_urgent_limit;
  logic                      [                7:0]                  ctrl_aging_threshold;
  logic                      [      UpperBits-1:0]                  ctrl_fabric_upper_bits;
  logic                                                             ctrl_l1_invalidate;

  // Bundles of the redundancy unit (names used by test benches, see the top-level document):
  // core_out[c] is what dl_core c drives and core_in[c] what it receives; slot_out[s] is what
  // slot s (its L0, data router and clock-gate enable) receives and slot_in[s] what it drives.
  dl_hmr_pkg::core_out_t     [       NumCores-1:0]                  core_out;
  dl_hmr_pkg::core_in_t      [       NumCores-1:0]                  core_in;
  // verilator lint_off UNUSEDSIGNAL
  // Only the main slots' backup reports and sleep flags go to the recovery unit.
  dl_hmr_pkg::core_out_t     [       NumCores-1:0]                  slot_out;
  // verilator lint_on UNUSEDSIGNAL
  dl_hmr_pkg::core_in_t      [       NumCores-1:0]                  slot_in;
  logic                      [       NumCores-1:0]                  core_hold;
  logic                      [       NumCores-1:0]                  core_clear;

  // redundancy-unit state: helpers, reservation clears, group status
  logic                      [       NumCores-1:0]                  core_helper;
  // verilator lint_off UNUSEDSIGNAL
  // The helper invalidate alone serves the verification environment (the L0 takes l0_inval).
  logic                      [       NumCores-1:0]                  l0_helper_inval;
  // verilator lint_on UNUSEDSIGNAL
  logic                      [       NumCores-1:0]                  resv_clear;
  // verilator lint_off UNUSEDSIGNAL
  // For the recovery unit and the test benches.
  dl_hmr_pkg::hmr_mode_e     [  NumGroupSlots-1:0]                  group_mode;
  logic                      [  NumGroupSlots-1:0]                  group_mismatch;
  logic                      [       NumCores-1:0]                  core_mismatch;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                             hmr_irq_host;
  logic                      [  NumIrqSources-1:0]                  ctrl_irq_source;

  // Redundancy unit: split-lock helper interrupts and group events (to dl_event), the lock
  // request, the SP-register writes and the no-majority flag (to dl_recovery)
  logic                      [       NumCores-1:0]                  hmr_helper_irq;
  logic                      [  NumGroupSlots-1:0]                  hmr_group_event;
  logic                      [  NumGroupSlots-1:0]                  group_nomajority;
  logic                      [  NumGroupSlots-1:0]                  sync_req;
  logic                      [       NumCores-1:0]                  sp_write;
  logic                      [       NumCores-1:0]                  sp_write_zero;

  // rapid recovery unit: restore ports, hold and clear requests of the group slots, release,
  // fault events, drain withdraw, interrupt masks while replaying, software recovery interrupt
  logic                      [       NumCores-1:0]                  restore_valid;
  dl_restore_t               [       NumCores-1:0]                  restore;
  logic                      [  NumGroupSlots-1:0]                  rec_hold;
  logic                      [       NumCores-1:0]                  rec_member_hold;
  logic                      [  NumGroupSlots-1:0]                  rec_clear;
  logic                      [  NumGroupSlots-1:0]                  rec_busy;
  logic                      [  NumGroupSlots-1:0]                  rec_held;
  logic                      [  NumGroupSlots-1:0]                  sync_fail;
  logic                      [  NumGroupSlots-1:0]                  group_release;
  logic                      [  NumGroupSlots-1:0]                  rec_event_valid;
  dl_hmr_pkg::fault_event_t  [  NumGroupSlots-1:0]                  rec_event;
  logic                      [       NumCores-1:0]                  rec_irq_mask;
  logic                      [       NumCores-1:0]                  rec_sw_irq;
  logic                                                             rec_irq_host;
  // main slots' data ports between the replay log and the data router
  logic                      [  NumGroupSlots-1:0]                  rec_rtr_req_valid;
  dl_data_req_t              [  NumGroupSlots-1:0]                  rec_rtr_req;
  logic                      [  NumGroupSlots-1:0]                  rec_rtr_gnt;
  logic                      [  NumGroupSlots-1:0]                  rec_rtr_cancel;
  logic                      [  NumGroupSlots-1:0]                  rec_rtr_rsp_valid;
  dl_data_rsp_t              [  NumGroupSlots-1:0]                  rec_rtr_rsp;
  logic                      [  NumGroupSlots-1:0]                  rec_grp_gnt;
  logic                      [  NumGroupSlots-1:0]                  rec_grp_rsp_valid;
  dl_data_rsp_t              [  NumGroupSlots-1:0]                  rec_grp_rsp;
  logic                      [  NumGroupSlots-1:0]                  rec_slot_sleep;
  dl_irq_t                   [       NumCores-1:0]                  rec_slot_irq;

  // slot <-> L0 fetch ports, fence.i
  logic                      [       NumCores-1:0]                  fetch_req_valid;
  dl_fetch_req_t             [       NumCores-1:0]                  fetch_req;
  logic                      [       NumCores-1:0]                  fetch_req_ready;
  logic                      [       NumCores-1:0]                  fetch_kill;
  logic                      [       NumCores-1:0]                  fetch_rsp_valid;
  dl_fetch_rsp_t             [       NumCores-1:0]                  fetch_rsp;
  logic                      [       NumCores-1:0]                  icache_flush;

  // L0 <-> L1
  logic                      [       NumCores-1:0]                  l1_req_valid;
  dl_icache_pkg::dl_l1_req_t [       NumCores-1:0]                  l1_req;
  logic                      [       NumCores-1:0]                  l1_req_ready;
  logic                      [       NumCores-1:0]                  l1_rsp_valid;
  dl_icache_pkg::dl_l1_rsp_t [       NumCores-1:0]                  l1_rsp;

  // scratchpad ports: core slots, DMA word ports, slave lanes
  logic                      [    NumSpmPorts-1:0]                  spm_req_valid;
  dl_spm_req_t               [    NumSpmPorts-1:0]                  spm_req;
  logic                      [    NumSpmPorts-1:0]                  spm_gnt;
  logic                      [    NumSpmPorts-1:0]                  spm_cancel;
  logic                      [    NumSpmPorts-1:0]                  spm_rsp_valid;
  dl_spm_rsp_t               [    NumSpmPorts-1:0]                  spm_rsp;

  // register-bus requesters: core slots, slave path, reserved, debug
  logic                      [     NumRegSrcs-1:0]                  reg_src_req_valid;
  dl_reg_req_t               [     NumRegSrcs-1:0]                  reg_src_req;
  logic                      [     NumRegSrcs-1:0][PageIdxBits-1:0] reg_src_req_page;
  logic                      [     NumRegSrcs-1:0]                  reg_src_req_ready;
  logic                      [     NumRegSrcs-1:0]                  reg_src_rsp_valid;
  dl_reg_rsp_t               [     NumRegSrcs-1:0]                  reg_src_rsp;

  // register targets, by page
  logic                      [       NumPages-1:0]                  reg_tgt_req_valid;
  dl_reg_req_t               [       NumPages-1:0]                  reg_tgt_req;
  // verilator lint_off UNUSEDSIGNAL
  // The alias flag serves the work queues, the event unit and the interrupt controller; the
  // other pages never receive an alias request.
  logic                      [       NumPages-1:0]                  reg_tgt_req_alias;
  // verilator lint_on UNUSEDSIGNAL
  logic                      [       NumPages-1:0]                  reg_tgt_req_ready;
  logic                      [       NumPages-1:0]                  reg_tgt_rsp_valid;
  dl_reg_rsp_t               [       NumPages-1:0]                  reg_tgt_rsp;
  logic                      [       NumPages-1:0]                  reg_tgt_rsp_ready;

  // fabric word sources of the core slots
  logic                      [       NumCores-1:0]                  fab_req_valid;
  dl_data_req_t              [       NumCores-1:0]                  fab_req;
  logic                      [       NumCores-1:0]                  fab_gnt;
  logic                      [       NumCores-1:0]                  fab_rsp_valid;
  dl_data_rsp_t              [       NumCores-1:0]                  fab_rsp;

  // debug module: slot requests and status, bus master ports, slave lanes before the merge
  logic                      [       NumCores-1:0]                  dbg_halt_req;
  logic                      [       NumCores-1:0]                  dbg_resume_req;
  logic                      [       NumCores-1:0]                  dbg_halted;
  logic                      [       NumCores-1:0]                  dbg_reg_req_valid;
  dl_dbg_reg_req_t           [       NumCores-1:0]                  dbg_reg_req;
  logic                      [       NumCores-1:0]                  dbg_reg_req_ready;
  logic                      [       NumCores-1:0]                  dbg_reg_rsp_valid;
  dl_dbg_reg_rsp_t           [       NumCores-1:0]                  dbg_reg_rsp;
  logic                                                             dbg_spm_req_valid;
  dl_spm_req_t                                                      dbg_spm_req;
  logic                                                             dbg_spm_gnt;
  logic                                                             dbg_spm_rsp_valid;
  dl_spm_rsp_t                                                      dbg_spm_rsp;
  logic                                                             dbg_fab_req_valid;
  dl_data_req_t                                                     dbg_fab_req;
  logic                                                             dbg_fab_gnt;
  logic                                                             dbg_fab_rsp_valid;
  dl_data_rsp_t                                                     dbg_fab_rsp;
  logic                      [                1:0]                  lane_req_valid;
  dl_spm_req_t               [                1:0]                  lane_req;
  logic                      [                1:0]                  lane_gnt;
  logic                      [                1:0]                  lane_cancel;
  logic                      [                1:0]                  lane_rsp_valid;
  dl_spm_rsp_t               [                1:0]                  lane_rsp;

  // L1 refill burst source
  dl_src_req_t                                                      refill_req;
  dl_src_resp_t                                                     refill_rsp;

  // Work-queue dispatcher: park and withdraw of blocking reads, push port, events, interrupt
  logic                      [     NumRegSrcs-1:0]                  event_park;
  logic                      [     NumRegSrcs-1:0]                  wq_park;
  // verilator lint_off UNUSEDSIGNAL
  // Requesters that are not core slots never park (the vector is indexed like the requesters).
  // verilator lint_on UNUSEDSIGNAL
  logic                      [     NumRegSrcs-1:0]                  reg_withdraw;
  logic                      [       NumCores-1:0]                  slot_clock_en;
  logic                      [       NumCores-1:0]                  rec_withdraw;
  logic                                                             wq_push_valid;
  dl_wq_push_t                                                      wq_push;
  logic                                                             wq_push_ready;
  logic                                                             wq_push_rsp_valid;
  logic                                                             wq_push_rsp_err;
  logic                      [  Cfg.NumQueues-1:0]                  wq_event;
  logic                                                             wq_irq_host;


  // Clock-gate enables of the slots (sleep, park, wake, busy fetch port, reset) and of the cores
  // (the fanned-out slot enable, opened by hold and clear).
  logic                      [       NumCores-1:0]                  slot_sleep;
  logic                      [       NumCores-1:0]                  slot_wake;
  logic                      [       NumCores-1:0]                  core_gate_en;

  for (genvar c = 0; c < NumCores; c++) begin : gen_slot_sleep
    assign slot_sleep[c]   = slot_out[c].sleep;
    assign slot_wake[c]    = slot_out[c].wake;
    assign core_clock_en[c] = core_in[c].clock_en;
  end

  dl_slot_clock #(
    .Cfg(Cfg)
  ) u_slot_clock (
    .clk_i            (clk_core_i),
    .rst_ni           (rst_core_n),
    .slot_sleep_i     (slot_sleep),
    .slot_wake_i      (slot_wake),
    .event_park_i     (event_park),
    .wq_park_i        (wq_park),
    .fetch_req_valid_i(fetch_req_valid),
    .fetch_req_ready_i(fetch_req_ready),
    .fetch_kill_i     (fetch_kill),
    .fetch_rsp_valid_i(fetch_rsp_valid),
    .slot_clock_en_o  (slot_clock_en),
    .core_clock_en_i  (core_clock_en),
    .core_hold_i      (core_hold),
    .core_clear_i     (core_clear),
    .core_gate_en_o   (core_gate_en)
  );

  // Replay masks of the slots' interrupts and halt requests, withdraw of parked reads, the main
  // slots' sleep for the recovery unit, L0 invalidates, responses of a member held alone.
  logic [NumCores-1:0] core_fetch_rsp_valid;
  logic [NumCores-1:0] core_data_rsp_valid;
  logic [NumCores-1:0] slot_halt_req;

  for (genvar c = 0; c < NumCores; c++) begin : gen_core_rsp
    assign fan_fetch_rsp_valid[c] = core_in[c].fetch_rsp_valid;
    assign fan_data_rsp_valid[c]  = core_in[c].data_rsp_valid;
  end

  dl_slot_ctrl #(
    .Cfg  (Cfg),
    .irq_t(dl_irq_t)
  ) u_slot_ctrl (
    .clk_i                 (clk_core_i),
    .rst_ni                (rst_core_n),
    .irq_mask_i            (rec_irq_mask),
    .event_irq_i           (event_irq),
    .halt_req_i            (dbg_halt_req),
    .slot_irq_o            (rec_slot_irq),
    .slot_halt_req_o       (slot_halt_req),
    .slot_sleep_i          (slot_sleep),
    .slot_wake_i           (slot_wake),
    .rec_withdraw_i        (rec_withdraw),
    .withdraw_o            (reg_withdraw),
    .rec_slot_sleep_o      (rec_slot_sleep),
    .core_helper_i         (core_helper),
    .l1_invalidate_i       (ctrl_l1_invalidate),
    .helper_inval_o        (l0_helper_inval),
    .l0_inval_o            (l0_inval),
    .member_hold_i         (rec_member_hold),
    .fetch_rsp_valid_i     (fan_fetch_rsp_valid),
    .data_rsp_valid_i      (fan_data_rsp_valid),
    .core_fetch_rsp_valid_o(core_fetch_rsp_valid),
    .core_data_rsp_valid_o (core_data_rsp_valid)
  );

  // ---------------------------------------------------------------------------------------------
  // Event unit and interrupt controller (pages PageEvent and PageIrqCtrl)
  // ---------------------------------------------------------------------------------------------

  // The split-lock helper interrupt reaches a helper-to-be through irq_o of its slot: its wake
  // opens the clock gate in WFI and withdraws a read parked at a barrier or in an event wait.
  dl_event #(
    .Cfg      (Cfg),
    .reg_req_t(dl_reg_req_t),
    .reg_rsp_t(dl_reg_rsp_t),
    .irq_t    (dl_irq_t)
  ) u_event (
    .clk_i            (clk_core_i),
    .rst_ni           (rst_core_n),
    .ev_req_valid_i   (reg_tgt_req_valid[TgtEvent]),
    .ev_req_ready_o   (reg_tgt_req_ready[TgtEvent]),
    .ev_req_i         (reg_tgt_req[TgtEvent]),
    .ev_req_alias_i   (reg_tgt_req_alias[TgtEvent]),
    .ev_rsp_valid_o   (reg_tgt_rsp_valid[TgtEvent]),
    .ev_rsp_ready_i   (reg_tgt_rsp_ready[TgtEvent]),
    .ev_rsp_o         (reg_tgt_rsp[TgtEvent]),
    .ic_req_valid_i   (reg_tgt_req_valid[TgtIrqCtrl]),
    .ic_req_ready_o   (reg_tgt_req_ready[TgtIrqCtrl]),
    .ic_req_i         (reg_tgt_req[TgtIrqCtrl]),
    .ic_req_alias_i   (reg_tgt_req_alias[TgtIrqCtrl]),
    .ic_rsp_valid_o   (reg_tgt_rsp_valid[TgtIrqCtrl]),
    .ic_rsp_ready_i   (reg_tgt_rsp_ready[TgtIrqCtrl]),
    .ic_rsp_o         (reg_tgt_rsp[TgtIrqCtrl]),
    .park_o           (event_park),
    .withdraw_i       (reg_withdraw),
    .core_helper_i    (core_helper),
    .irq_i            (irq_sync),
    .helper_irq_i     (hmr_helper_irq),
    .sw_recovery_irq_i(rec_sw_irq),
    .dma_event_i      (dma_event),
    .wq_event_i       (wq_event),
    .group_event_i    (hmr_group_event),
    .irq_o            (event_irq),
    .irq_host_o       (event_irq_host)
  );

  // ---------------------------------------------------------------------------------------------
  // Cores (gated clock) and core slots (dl_l0, dl_data_router, slot-side inputs)
  // ---------------------------------------------------------------------------------------------

  for (genvar c = 0; c < NumCores; c++) begin : gen_slot
    logic            clk_gated;
    logic            sleep;  // core c's own sleep and wake outputs
    logic            wake;
    // verilator lint_off UNUSEDSIGNAL
    // The commit trace serves the verification environment only.
    dl_trace_t [1:0] trace;
    // The L0's performance events have no counter yet.
    logic            l0_perf_fetch;
    logic            l0_perf_miss;
    logic            l0_perf_prefetch;
    logic            l0_perf_stall;
    // verilator lint_on UNUSEDSIGNAL

    assign sleep = core_out[c].sleep;
    assign wake  = core_out[c].wake;

    // The recovery unit holds an outvoted triple member alone (rapid recovery document,
    // Outvoted member): its majority runs on, and none of its responses reach the member
    // (dl_slot_ctrl). That hold reaches the core through dl_hmr's hold gate (core_hold).
    logic hold;
    assign hold = core_hold[c];

    // The enable comes from dl_hmr: the main slot's enable for every member of a group, so that
    // the members sleep and wake in the same cycle; hold and clear open it (dl_slot_clock).
    dl_clock_gate u_clock_gate (
      .clk_i    (clk_core_i),
      .en_i     (core_gate_en[c]),
      .test_en_i(test_mode_i),
      .clk_o    (clk_gated)
    );

    dl_core #(
      .Cfg(Cfg)
    ) u_core (
      .clk_i              (clk_gated),
      .rst_ni             (rst_core_n),
      .clear_i            (core_clear[c]),
      .hold_i             (hold),
      .fetch_enable_i     (core_in[c].fetch_enable),
      .boot_addr_i        (core_in[c].boot_addr),
      .hart_id_i          (core_in[c].hart_id),
      .fetch_req_valid_o  (core_out[c].fetch_req_valid),
      .fetch_req_o        (core_out[c].fetch_req),
      .fetch_req_ready_i  (core_in[c].fetch_req_ready),
      .fetch_kill_o       (core_out[c].fetch_kill),
      .fetch_rsp_valid_i  (core_fetch_rsp_valid[c]),
      .fetch_rsp_i        (core_in[c].fetch_rsp),
      .icache_flush_o     (core_out[c].icache_flush),
      .data_req_valid_o   (core_out[c].data_req_valid),
      .data_req_o         (core_out[c].data_req),
      .data_gnt_i         (core_in[c].data_gnt),
      .data_cancel_o      (core_out[c].data_cancel),
      .data_rsp_valid_i   (core_data_rsp_valid[c]),
      .data_rsp_i         (core_in[c].data_rsp),
      .irq_i              (core_in[c].irq),
      .debug_halt_req_i   (core_in[c].debug_halt_req),
      .debug_resume_req_i (core_in[c].debug_resume_req),
      .debug_halted_o     (core_out[c].debug_halted),
      .dbg_reg_req_valid_i(core_in[c].dbg_reg_req_valid),
      .dbg_reg_req_i      (core_in[c].dbg_reg_req),
      .dbg_reg_req_ready_o(core_out[c].dbg_reg_req_ready),
      .dbg_reg_rsp_valid_o(core_out[c].dbg_reg_rsp_valid),
      .dbg_reg_rsp_o      (core_out[c].dbg_reg_rsp),
      .backup_o           (core_out[c].backup),
      .restore_valid_i    (restore_valid[c]),
      .restore_i          (restore[c]),
      .sleep_o            (core_out[c].sleep),
      .wake_o             (core_out[c].wake),
      .trace_o            (trace)
    );

    // Slot-side inputs of core c. The clock runs while the slot's core is awake or something
    // would wake it (architecture, Clocks and resets); wake is combinational from the core's
    // inputs and stable state, so the enable is settled before the edge that the clock gate's
    // latch samples. It also runs while the reset is asserted: a gate that powered up closed
    // (sleep flop at 1) would otherwise give the core no clock edge in reset, and the reset
    // only reaches its flops through their asynchronous input (in simulation: only on a falling
    // reset edge). The term is a flop on the ungated clock, set by the reset and cleared one
    // edge after its release, so it meets the latch's timing. A parked blocking read gates the
    // clock like WFI (slot_clock_en). The event unit's interrupts and the debug module's halt
    // request are masked while the main slot's replay log replays (rec_irq_mask), so that the
    // replayed stream takes the path of the logged one.
    assign slot_in[c].clock_en          = slot_clock_en[c];
    assign slot_in[c].hart_id           = 32'(c);
    assign slot_in[c].boot_addr         = ctrl_boot_addr[c];
    assign slot_in[c].fetch_enable      = ctrl_fetch_enable[c];
    assign slot_in[c].irq               = rec_slot_irq[c];
    assign slot_in[c].debug_halt_req    = slot_halt_req[c];
    assign slot_in[c].debug_resume_req  = dbg_resume_req[c];
    assign slot_in[c].dbg_reg_req_valid = dbg_reg_req_valid[c];
    assign slot_in[c].dbg_reg_req       = dbg_reg_req[c];
    assign dbg_halted[c]                = slot_out[c].debug_halted;
    assign dbg_reg_req_ready[c]         = slot_out[c].dbg_reg_req_ready;
    assign dbg_reg_rsp_valid[c]         = slot_out[c].dbg_reg_rsp_valid;
    assign dbg_reg_rsp[c]               = slot_out[c].dbg_reg_rsp;

    assign fetch_req_valid[c]           = slot_out[c].fetch_req_valid;
    assign fetch_req[c]                 = slot_out[c].fetch_req;
    assign fetch_kill[c]                = slot_out[c].fetch_kill;
    assign icache_flush[c]              = slot_out[c].icache_flush;
    assign slot_in[c].fetch_req_ready   = fetch_req_ready[c];
    assign slot_in[c].fetch_rsp_valid   = fetch_rsp_valid[c];
    assign slot_in[c].fetch_rsp         = fetch_rsp[c];

    // A helper's L0 is idle while its group exists and missed the group's fence.i: it is
    // invalidated in the first cycle the core is independent again (before its first lookup).
    dl_l0 #(
      .Cfg(Cfg)
    ) u_l0 (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_n),
      .fetch_req_valid_i(fetch_req_valid[c]),
      .fetch_req_i      (fetch_req[c]),
      .fetch_req_ready_o(fetch_req_ready[c]),
      .fetch_kill_i     (fetch_kill[c]),
      .fetch_rsp_valid_o(fetch_rsp_valid[c]),
      .fetch_rsp_o      (fetch_rsp[c]),
      .flush_i          (icache_flush[c]),
      .inval_i          (l0_inval[c]),
      .l1_req_valid_o   (l1_req_valid[c]),
      .l1_req_o         (l1_req[c]),
      .l1_req_ready_i   (l1_req_ready[c]),
      .l1_rsp_valid_i   (l1_rsp_valid[c]),
      .l1_rsp_i         (l1_rsp[c]),
      .perf_fetch_o     (l0_perf_fetch),
      .perf_miss_o      (l0_perf_miss),
      .perf_prefetch_o  (l0_perf_prefetch),
      .perf_stall_o     (l0_perf_stall)
    );

    // A main slot's data port passes the recovery unit's replay log; the others go straight.
    logic         rtr_req_valid;
    dl_data_req_t rtr_req;
    logic         rtr_gnt;
    logic         rtr_cancel;
    logic         rtr_rsp_valid;
    dl_data_rsp_t rtr_rsp;

    if (c < NumGroupSlots) begin : gen_replay_port
      assign rtr_req_valid             = rec_rtr_req_valid[c];
      assign rtr_req                   = rec_rtr_req[c];
      assign rtr_cancel                = rec_rtr_cancel[c];
      assign rec_rtr_gnt[c]            = rtr_gnt;
      assign rec_rtr_rsp_valid[c]      = rtr_rsp_valid;
      assign rec_rtr_rsp[c]            = rtr_rsp;
      assign slot_in[c].data_gnt       = rec_grp_gnt[c];
      assign slot_in[c].data_rsp_valid = rec_grp_rsp_valid[c];
      assign slot_in[c].data_rsp       = rec_grp_rsp[c];
    end else begin : gen_direct_port
      assign rtr_req_valid             = slot_out[c].data_req_valid;
      assign rtr_req                   = slot_out[c].data_req;
      assign rtr_cancel                = slot_out[c].data_cancel;
      assign slot_in[c].data_gnt       = rtr_gnt;
      assign slot_in[c].data_rsp_valid = rtr_rsp_valid;
      assign slot_in[c].data_rsp       = rtr_rsp;
    end

    dl_data_router #(
      .Cfg    (Cfg),
      .SlotIdx(c)
    ) u_data_router (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_n),
      .core_req_valid_i(rtr_req_valid),
      .core_req_i      (rtr_req),
      .core_gnt_o      (rtr_gnt),
      .core_cancel_i   (rtr_cancel),
      .core_rsp_valid_o(rtr_rsp_valid),
      .core_rsp_o      (rtr_rsp),
      .qos_class_i     (ctrl_core_class[c]),
      .spm_req_valid_o (spm_req_valid[c]),
      .spm_req_o       (spm_req[c]),
      .spm_gnt_i       (spm_gnt[c]),
      .spm_cancel_o    (spm_cancel[c]),
      .spm_rsp_valid_i (spm_rsp_valid[c]),
      .spm_rsp_i       (spm_rsp[c]),
      .reg_req_valid_o (reg_src_req_valid[c]),
      .reg_req_o       (reg_src_req[c]),
      .reg_req_page_o  (reg_src_req_page[c]),
      .reg_req_ready_i (reg_src_req_ready[c]),
      .reg_rsp_valid_i (reg_src_rsp_valid[c]),
      .reg_rsp_i       (reg_src_rsp[c]),
      .fab_req_valid_o (fab_req_valid[c]),
      .fab_req_o       (fab_req[c]),
      .fab_gnt_i       (fab_gnt[c]),
      .fab_rsp_valid_i (fab_rsp_valid[c]),
      .fab_rsp_i       (fab_rsp[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Redundancy unit (page PageHmr) between the cores and their slots
  // ---------------------------------------------------------------------------------------------

  dl_hmr #(
    .Cfg       (Cfg),
    .core_out_t(dl_hmr_pkg::core_out_t),
    .core_in_t (dl_hmr_pkg::core_in_t),
    .reg_req_t (dl_reg_req_t),
    .reg_rsp_t (dl_reg_rsp_t)
  ) u_hmr (
    .clk_i           (clk_core_i),
    .rst_ni          (rst_core_n),
    .core_out_i      (core_out),
    .core_in_o       (core_in),
    .core_hold_o     (core_hold),
    .core_clear_o    (core_clear),
    .slot_out_o      (slot_out),
    .slot_in_i       (slot_in),
    .reg_req_valid_i (reg_tgt_req_valid[TgtHmr]),
    .reg_req_ready_o (reg_tgt_req_ready[TgtHmr]),
    .reg_req_i       (reg_tgt_req[TgtHmr]),
    .reg_rsp_valid_o (reg_tgt_rsp_valid[TgtHmr]),
    .reg_rsp_ready_i (reg_tgt_rsp_ready[TgtHmr]),
    .reg_rsp_o       (reg_tgt_rsp[TgtHmr]),
    .group_mode_o    (group_mode),
    .core_helper_o   (core_helper),
    .resv_clear_o    (resv_clear),
    .group_mismatch_o(group_mismatch),
    .core_mismatch_o (core_mismatch),
    .fault_valid_o   (fault_valid_o),
    .fault_code_o    (fault_code_o),
    .irq_host_o      (hmr_irq_host),

    // split-lock
    .group_nomajority_o(group_nomajority),
    .helper_irq_o      (hmr_helper_irq),
    .group_event_o     (hmr_group_event),
    .sync_req_o        (sync_req),
    .sp_write_o        (sp_write),
    .sp_write_zero_o   (sp_write_zero),

    // recovery unit: hold, clear, busy and held state of its sequences, the lock's failure, the
    // release of a recovered or locked group, its fault events
    .rec_hold_i       (rec_hold),
    .rec_clear_i      (rec_clear),
    .rec_member_hold_i(rec_member_hold),
    .rec_busy_i       (rec_busy),
    .rec_held_i       (rec_held),
    .sync_fail_i      (sync_fail),
    .group_release_i  (group_release),
    .rec_event_valid_i(rec_event_valid),
    .rec_event_i      (rec_event)
  );

  // A helper's L0 is invalidated in the first cycle its core is independent again (dl_slot_ctrl).

  // ---------------------------------------------------------------------------------------------
  // Rapid recovery unit (page PageRecovery): backup sets, replay logs on the main slots' data
  // ports, recovery sequences
  // ---------------------------------------------------------------------------------------------

  dl_pkg::dl_backup_t [NumGroupSlots-1:0] rec_slot_report;
  logic [NumGroupSlots-1:0] rec_grp_req_valid;
  dl_data_req_t [NumGroupSlots-1:0] rec_grp_req;
  logic [NumGroupSlots-1:0] rec_grp_cancel;

  for (genvar g = 0; g < NumGroupSlots; g++) begin : gen_rec_slot
    assign rec_slot_report[g]   = slot_out[g].backup;
    assign rec_grp_req_valid[g] = slot_out[g].data_req_valid;
    assign rec_grp_req[g]       = slot_out[g].data_req;
    assign rec_grp_cancel[g]    = slot_out[g].data_cancel;
  end

  // Slot interrupts: the event unit's (helper and software-recovery requests included), all
  // masked while the main slot's log replays (dl_slot_ctrl).

  dl_recovery #(
    .Cfg             (Cfg),
    .data_req_t      (dl_data_req_t),
    .data_rsp_t      (dl_data_rsp_t),
    .backup_t        (dl_pkg::dl_backup_t),
    .restore_t       (dl_restore_t),
    .reg_req_t       (dl_reg_req_t),
    .reg_rsp_t       (dl_reg_rsp_t),
    .RetireOnResponse(1'b0)
  ) u_recovery (
    .clk_i             (clk_core_i),
    .rst_ni            (rst_core_n),
    .group_mode_i      (group_mode),
    .core_helper_i     (core_helper),
    .group_mismatch_i  (group_mismatch),
    .core_mismatch_i   (core_mismatch),
    .group_nomajority_i(group_nomajority),
    .sync_req_i        (sync_req),
    .sp_write_i        (sp_write),
    .sp_write_zero_i   (sp_write_zero),
    .slot_report_i     (rec_slot_report),
    .slot_sleep_i      (rec_slot_sleep),
    .grp_req_valid_i   (rec_grp_req_valid),
    .grp_req_i         (rec_grp_req),
    .grp_gnt_o         (rec_grp_gnt),
    .grp_cancel_i      (rec_grp_cancel),
    .grp_rsp_valid_o   (rec_grp_rsp_valid),
    .grp_rsp_o         (rec_grp_rsp),
    .rtr_req_valid_o   (rec_rtr_req_valid),
    .rtr_req_o         (rec_rtr_req),
    .rtr_gnt_i         (rec_rtr_gnt),
    .rtr_cancel_o      (rec_rtr_cancel),
    .rtr_rsp_valid_i   (rec_rtr_rsp_valid),
    .rtr_rsp_i         (rec_rtr_rsp),
    .reg_req_valid_i   (reg_tgt_req_valid[TgtRecovery]),
    .reg_req_ready_o   (reg_tgt_req_ready[TgtRecovery]),
    .reg_req_i         (reg_tgt_req[TgtRecovery]),
    .reg_rsp_valid_o   (reg_tgt_rsp_valid[TgtRecovery]),
    .reg_rsp_ready_i   (reg_tgt_rsp_ready[TgtRecovery]),
    .reg_rsp_o         (reg_tgt_rsp[TgtRecovery]),
    .rec_hold_o        (rec_hold),
    .rec_member_hold_o (rec_member_hold),
    .rec_clear_o       (rec_clear),
    .group_release_o   (group_release),
    .rec_busy_o        (rec_busy),
    .sync_fail_o       (sync_fail),
    .rec_held_o        (rec_held),
    .rec_event_valid_o (rec_event_valid),
    .rec_event_o       (rec_event),
    .restore_valid_o   (restore_valid),
    .restore_o         (restore),
    .rec_withdraw_o    (rec_withdraw),
    .irq_mask_o        (rec_irq_mask),
    .sw_recovery_irq_o (rec_sw_irq),
    .irq_host_o        (rec_irq_host)
  );

  // ---------------------------------------------------------------------------------------------
  // Shared L1 instruction cache
  // ---------------------------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // The L1's performance events have no counter yet.
  logic [6:0] l1_perf;
  // verilator lint_on UNUSEDSIGNAL

  dl_l1 #(
    .Cfg       (Cfg),
    .src_req_t (dl_src_req_t),
    .src_resp_t(dl_src_resp_t)
  ) u_l1 (
    .clk_i              (clk_core_i),
    .rst_ni             (rst_core_n),
    .l0_req_valid_i     (l1_req_valid),
    .l0_req_i           (l1_req),
    .l0_req_ready_o     (l1_req_ready),
    .l0_rsp_valid_o     (l1_rsp_valid),
    .l0_rsp_o           (l1_rsp),
    .flush_i            (icache_flush),
    .inval_i            (ctrl_l1_invalidate),
    .fabric_upper_bits_i(ctrl_fabric_upper_bits),
    .src_req_o          (refill_req),
    .src_resp_i         (refill_rsp),
    .perf_lookup_o      (l1_perf[0]),
    .perf_hit_o         (l1_perf[1]),
    .perf_miss_o        (l1_perf[2]),
    .perf_merge_o       (l1_perf[3]),
    .perf_prefetch_o    (l1_perf[4]),
    .perf_lookup_stall_o(l1_perf[5]),
    .perf_read_stall_o  (l1_perf[6])
  );

  // ---------------------------------------------------------------------------------------------
  // Scratchpad
  // ---------------------------------------------------------------------------------------------

  dl_spm #(
    .Cfg(Cfg)
  ) u_spm (
    .clk_i            (clk_core_i),
    .rst_ni           (rst_core_n),
    .req_valid_i      (spm_req_valid),
    .req_i            (spm_req),
    .gnt_o            (spm_gnt),
    .cancel_i         (spm_cancel),
    .rsp_valid_o      (spm_rsp_valid),
    .rsp_o            (spm_rsp),
    .resv_clear_i     (resv_clear),
    .class_weight_i   (ctrl_class_weight),
    .urgent_limit_i   (ctrl_urgent_limit),
    .aging_threshold_i(ctrl_aging_threshold),
    .reg_req_valid_i  (reg_tgt_req_valid[TgtSpm]),
    .reg_req_ready_o  (reg_tgt_req_ready[TgtSpm]),
    .reg_req_i        (reg_tgt_req[TgtSpm]),
    .reg_rsp_valid_o  (reg_tgt_rsp_valid[TgtSpm]),
    .reg_rsp_ready_i  (reg_tgt_rsp_ready[TgtSpm]),
    .reg_rsp_o        (reg_tgt_rsp[TgtSpm])
  );

  // ---------------------------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------------------------

  // The reserved slave index stays idle.
  assign reg_src_req_valid[RegSrcReserved] = 1'b0;
  assign reg_src_req[RegSrcReserved]       = '0;
  assign reg_src_req_page[RegSrcReserved]  = '0;

  // verilator lint_off UNUSEDSIGNAL
  // Ready and response of the idle requester.
  logic unused_reg_src;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_reg_src = ^{reg_src_req_ready[RegSrcReserved], reg_src_rsp_valid[RegSrcReserved],
                            reg_src_rsp[RegSrcReserved]};

  dl_periph_xbar #(
    .Cfg        (Cfg),
    .PagePresent(PagePresent)
  ) u_periph_xbar (
    .clk_i          (clk_core_i),
    .rst_ni         (rst_core_n),
    .src_req_valid_i(reg_src_req_valid),
    .src_req_i      (reg_src_req),
    .src_req_page_i (reg_src_req_page),
    .src_req_ready_o(reg_src_req_ready),
    .src_rsp_valid_o(reg_src_rsp_valid),
    .src_rsp_o      (reg_src_rsp),
    .tgt_req_valid_o(reg_tgt_req_valid),
    .tgt_req_o      (reg_tgt_req),
    .tgt_req_alias_o(reg_tgt_req_alias),
    .tgt_req_ready_i(reg_tgt_req_ready),
    .tgt_rsp_valid_i(reg_tgt_rsp_valid),
    .tgt_rsp_i      (reg_tgt_rsp),
    .tgt_rsp_ready_o(reg_tgt_rsp_ready)
  );

  // Pages without a target: the crossbar answers err and never requests them (PagePresent).
  // verilator lint_off UNUSEDSIGNAL
  // Request and response-ready of the absent pages.
  logic [NumPages-1:0] unused_reg_tgt;
  // verilator lint_on UNUSEDSIGNAL
  for (genvar p = 0; p < NumPages; p++) begin : gen_page_absent
    if (!PagePresent[p]) begin : gen_absent
      assign reg_tgt_req_ready[p] = 1'b0;
      assign reg_tgt_rsp_valid[p] = 1'b0;
      assign reg_tgt_rsp[p]       = '0;
      assign unused_reg_tgt[p]    = ^{reg_tgt_req_valid[p], reg_tgt_req[p], reg_tgt_rsp_ready[p]};
    end else begin : gen_present
      assign unused_reg_tgt[p] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Work-queue dispatcher (page PageWq, the alias sub-window and the slave port's push page)
  // ---------------------------------------------------------------------------------------------

  // A parked read of a core slot is withdrawn while the recovery unit drains the slot's group or
  // an enabled interrupt or debug request of the slot's (logical) core is pending; the other
  // requesters never park. In a group the main slot carries the group's accesses, so the group
  // pops, parks and is withdrawn as its main core.
  // The withdraws come from dl_slot_ctrl.

  dl_wq #(
    .Cfg      (Cfg),
    .reg_req_t(dl_reg_req_t),
    .reg_rsp_t(dl_reg_rsp_t),
    .push_t   (dl_wq_push_t)
  ) u_wq (
    .clk_i           (clk_core_i),
    .rst_ni          (rst_core_n),
    .reg_req_valid_i (reg_tgt_req_valid[TgtWq]),
    .reg_req_ready_o (reg_tgt_req_ready[TgtWq]),
    .reg_req_i       (reg_tgt_req[TgtWq]),
    .reg_req_alias_i (reg_tgt_req_alias[TgtWq]),
    .reg_rsp_valid_o (reg_tgt_rsp_valid[TgtWq]),
    .reg_rsp_ready_i (reg_tgt_rsp_ready[TgtWq]),
    .reg_rsp_o       (reg_tgt_rsp[TgtWq]),
    .withdraw_i      (reg_withdraw),
    .park_o          (wq_park),
    .push_valid_i    (wq_push_valid),
    .push_i          (wq_push),
    .push_ready_o    (wq_push_ready),
    .push_rsp_valid_o(wq_push_rsp_valid),
    .push_rsp_err_o  (wq_push_rsp_err),
    .event_o         (wq_event),
    .irq_host_o      (wq_irq_host)
  );

  // ---------------------------------------------------------------------------------------------
  // Cluster control (page PageClusterCtrl)
  // ---------------------------------------------------------------------------------------------

  // DMA unit's host interrupt source (dl_dma is instantiated below).
  logic dma_irq_host;

  // Host interrupt sources: dl_hmr's, dl_recovery's, the work queues' (watermarks, overflow),
  // dl_dma's and the event unit's (host event buffer).
  always_comb begin : proc_irq_source
    ctrl_irq_source                  = '0;
    ctrl_irq_source[HostIrqHmr]      = hmr_irq_host;
    ctrl_irq_source[HostIrqRecovery] = rec_irq_host;
    ctrl_irq_source[HostIrqWq]       = wq_irq_host;
    ctrl_irq_source[HostIrqDma]      = dma_irq_host;
    ctrl_irq_source[HostIrqEvent]    = event_irq_host;
  end

  dl_cluster_ctrl #(
    .Cfg          (Cfg),
    .NumIrqSources(NumIrqSources)
  ) u_cluster_ctrl (
    .clk_i              (clk_core_i),
    .rst_ni             (rst_core_n),
    .req_valid_i        (reg_tgt_req_valid[TgtCtrl]),
    .req_ready_o        (reg_tgt_req_ready[TgtCtrl]),
    .req_i              (reg_tgt_req[TgtCtrl]),
    .rsp_valid_o        (reg_tgt_rsp_valid[TgtCtrl]),
    .rsp_ready_i        (reg_tgt_rsp_ready[TgtCtrl]),
    .rsp_o              (reg_tgt_rsp[TgtCtrl]),
    .fetch_enable_o     (ctrl_fetch_enable),
    .boot_addr_o        (ctrl_boot_addr),
    .core_class_o       (ctrl_core_class),
    .axqos_class_map_o  (ctrl_axqos_class_map),
    .class_weight_o     (ctrl_class_weight),
    .urgent_limit_o     (ctrl_urgent_limit),
    .aging_threshold_o  (ctrl_aging_threshold),
    .fabric_upper_bits_o(ctrl_fabric_upper_bits),
    .l1_invalidate_o    (ctrl_l1_invalidate),
    .irq_source_i       (ctrl_irq_source),
    .irq_host_o         (irq_host_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Fabric bridge: AXI master and slave halves (page PageFabric)
  // ---------------------------------------------------------------------------------------------

  dl_src_req_t  [Cfg.DmaChannels-1:0] dma_fab_req;
  dl_src_resp_t [Cfg.DmaChannels-1:0] dma_fab_rsp;

  dl_fabric #(
    .Cfg          (Cfg),
    .slv_req_t    (axi_slv_req_t),
    .slv_resp_t   (axi_slv_resp_t),
    .mst_req_t    (axi_mst_req_t),
    .mst_resp_t   (axi_mst_resp_t),
    .src_req_t    (dl_src_req_t),
    .src_resp_t   (dl_src_resp_t),
    .PagePresent  (PagePresent),
    .WqPushPresent(1'b1)
  ) u_fabric (
    .clk_i              (clk_core_i),
    .rst_ni             (rst_core_n),
    .clk_fabric_i       (clk_fabric_i),
    .rst_fabric_ni      (rst_fabric_n),
    .slv_req_i          (slv_req_i),
    .slv_resp_o         (slv_resp_o),
    .mst_req_o          (mst_req_o),
    .mst_resp_i         (mst_resp_i),
    .fabric_upper_bits_i(ctrl_fabric_upper_bits),
    .refill_req_i       (refill_req),
    .refill_rsp_o       (refill_rsp),
    .dma_req_i          (dma_fab_req),
    .dma_rsp_o          (dma_fab_rsp),
    .core_req_valid_i   (fab_req_valid),
    .core_req_i         (fab_req),
    .core_gnt_o         (fab_gnt),
    .core_rsp_valid_o   (fab_rsp_valid),
    .core_rsp_o         (fab_rsp),
    .dbg_req_valid_i    (dbg_fab_req_valid),
    .dbg_req_i          (dbg_fab_req),
    .dbg_gnt_o          (dbg_fab_gnt),
    .dbg_rsp_valid_o    (dbg_fab_rsp_valid),
    .dbg_rsp_o          (dbg_fab_rsp),
    .tgt_req_valid_i    (reg_tgt_req_valid[TgtFabric]),
    .tgt_req_i          (reg_tgt_req[TgtFabric]),
    .tgt_req_ready_o    (reg_tgt_req_ready[TgtFabric]),
    .tgt_rsp_valid_o    (reg_tgt_rsp_valid[TgtFabric]),
    .tgt_rsp_o          (reg_tgt_rsp[TgtFabric]),
    .tgt_rsp_ready_i    (reg_tgt_rsp_ready[TgtFabric]),
    .axqos_class_map_i  (ctrl_axqos_class_map),
    .lane_req_valid_o   (lane_req_valid),
    .lane_req_o         (lane_req),
    .lane_gnt_i         (lane_gnt),
    .lane_cancel_o      (lane_cancel),
    .lane_rsp_valid_i   (lane_rsp_valid),
    .lane_rsp_i         (lane_rsp),
    .slv_reg_req_valid_o(reg_src_req_valid[RegSrcSlave]),
    .slv_reg_req_o      (reg_src_req[RegSrcSlave]),
    .slv_reg_req_page_o (reg_src_req_page[RegSrcSlave]),
    .slv_reg_req_ready_i(reg_src_req_ready[RegSrcSlave]),
    .slv_reg_rsp_valid_i(reg_src_rsp_valid[RegSrcSlave]),
    .slv_reg_rsp_i      (reg_src_rsp[RegSrcSlave]),
    .wq_push_valid_o    (wq_push_valid),
    .wq_push_o          (wq_push),
    .wq_push_ready_i    (wq_push_ready),
    .wq_push_rsp_valid_i(wq_push_rsp_valid),
    .wq_push_rsp_err_i  (wq_push_rsp_err)
  );

  // ---------------------------------------------------------------------------------------------
  // DMA unit (page PageDma): fabric burst sources 1 .. DmaChannels, scratchpad DMA word ports,
  // completion events and host interrupt source
  // ---------------------------------------------------------------------------------------------

  dl_dma #(
    .Cfg       (Cfg),
    .src_req_t (dl_src_req_t),
    .src_resp_t(dl_src_resp_t),
    .spm_req_t (dl_spm_req_t),
    .spm_rsp_t (dl_spm_rsp_t),
    .reg_req_t (dl_reg_req_t),
    .reg_rsp_t (dl_reg_rsp_t)
  ) u_dma (
    .clk_i              (clk_core_i),
    .rst_ni             (rst_core_n),
    .reg_req_valid_i    (reg_tgt_req_valid[TgtDma]),
    .reg_req_ready_o    (reg_tgt_req_ready[TgtDma]),
    .reg_req_i          (reg_tgt_req[TgtDma]),
    .reg_rsp_valid_o    (reg_tgt_rsp_valid[TgtDma]),
    .reg_rsp_ready_i    (reg_tgt_rsp_ready[TgtDma]),
    .reg_rsp_o          (reg_tgt_rsp[TgtDma]),
    .fabric_upper_bits_i(ctrl_fabric_upper_bits),
    .fab_req_o          (dma_fab_req),
    .fab_rsp_i          (dma_fab_rsp),
    .spm_req_valid_o    (spm_req_valid[SpmDma0+:Cfg.DmaWordPorts]),
    .spm_req_o          (spm_req[SpmDma0+:Cfg.DmaWordPorts]),
    .spm_gnt_i          (spm_gnt[SpmDma0+:Cfg.DmaWordPorts]),
    .spm_cancel_o       (spm_cancel[SpmDma0+:Cfg.DmaWordPorts]),
    .spm_rsp_valid_i    (spm_rsp_valid[SpmDma0+:Cfg.DmaWordPorts]),
    .spm_rsp_i          (spm_rsp[SpmDma0+:Cfg.DmaWordPorts]),
    .event_o            (dma_event),
    .irq_host_o         (dma_irq_host)
  );

  // ---------------------------------------------------------------------------------------------
  // Slave lanes: lane 1 straight to its scratchpad port, lane 0 through the debug module's merge
  // ---------------------------------------------------------------------------------------------

  assign spm_req_valid[SpmLane0+1] = lane_req_valid[1];
  assign spm_req[SpmLane0+1]       = lane_req[1];
  assign spm_cancel[SpmLane0+1]    = lane_cancel[1];
  assign lane_gnt[1]               = spm_gnt[SpmLane0+1];
  assign lane_rsp_valid[1]         = spm_rsp_valid[SpmLane0+1];
  assign lane_rsp[1]               = spm_rsp[SpmLane0+1];

  dl_debug_spm_merge #(
    .spm_req_t(dl_spm_req_t),
    .spm_rsp_t(dl_spm_rsp_t)
  ) u_debug_spm_merge (
    .clk_i           (clk_core_i),
    .rst_ni          (rst_core_n),
    .lane_req_valid_i(lane_req_valid[0]),
    .lane_req_i      (lane_req[0]),
    .lane_gnt_o      (lane_gnt[0]),
    .lane_cancel_i   (lane_cancel[0]),
    .lane_rsp_valid_o(lane_rsp_valid[0]),
    .lane_rsp_o      (lane_rsp[0]),
    .dbg_req_valid_i (dbg_spm_req_valid),
    .dbg_req_i       (dbg_spm_req),
    .dbg_gnt_o       (dbg_spm_gnt),
    .dbg_rsp_valid_o (dbg_spm_rsp_valid),
    .dbg_rsp_o       (dbg_spm_rsp),
    .spm_req_valid_o (spm_req_valid[SpmLane0]),
    .spm_req_o       (spm_req[SpmLane0]),
    .spm_gnt_i       (spm_gnt[SpmLane0]),
    .spm_cancel_o    (spm_cancel[SpmLane0]),
    .spm_rsp_valid_i (spm_rsp_valid[SpmLane0]),
    .spm_rsp_i       (spm_rsp[SpmLane0])
  );

  // ---------------------------------------------------------------------------------------------
  // Debug module (APB4 on clk_fabric): halt, resume and register access of the slots, memory
  // access through the scratchpad merge, the register bus and the fabric's debug word source
  // ---------------------------------------------------------------------------------------------

  dl_debug #(
    .Cfg       (Cfg),
    .apb_req_t (apb_req_t),
    .apb_resp_t(apb_resp_t)
  ) u_debug (
    .clk_fabric_i       (clk_fabric_i),
    .rst_fabric_ni      (rst_fabric_n),
    .apb_req_i          (apb_req_i),
    .apb_resp_o         (apb_resp_o),
    .clk_i              (clk_core_i),
    .rst_ni             (rst_core_n),
    .core_helper_i      (core_helper),
    .core_held_i        (core_hold),
    .halted_i           (dbg_halted),
    .halt_req_o         (dbg_halt_req),
    .resume_req_o       (dbg_resume_req),
    .dbg_reg_req_valid_o(dbg_reg_req_valid),
    .dbg_reg_req_o      (dbg_reg_req),
    .dbg_reg_req_ready_i(dbg_reg_req_ready),
    .dbg_reg_rsp_valid_i(dbg_reg_rsp_valid),
    .dbg_reg_rsp_i      (dbg_reg_rsp),
    .spm_req_valid_o    (dbg_spm_req_valid),
    .spm_req_o          (dbg_spm_req),
    .spm_gnt_i          (dbg_spm_gnt),
    .spm_rsp_valid_i    (dbg_spm_rsp_valid),
    .spm_rsp_i          (dbg_spm_rsp),
    .reg_req_valid_o    (reg_src_req_valid[RegSrcDebug]),
    .reg_req_o          (reg_src_req[RegSrcDebug]),
    .reg_req_page_o     (reg_src_req_page[RegSrcDebug]),
    .reg_req_ready_i    (reg_src_req_ready[RegSrcDebug]),
    .reg_rsp_valid_i    (reg_src_rsp_valid[RegSrcDebug]),
    .reg_rsp_i          (reg_src_rsp[RegSrcDebug]),
    .fab_req_valid_o    (dbg_fab_req_valid),
    .fab_req_o          (dbg_fab_req),
    .fab_gnt_i          (dbg_fab_gnt),
    .fab_rsp_valid_i    (dbg_fab_rsp_valid),
    .fab_rsp_i          (dbg_fab_rsp)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

  // The reserved slave index never gets a register response.
  assert property (@(posedge clk_core_i) disable iff (!rst_core_n)
                   !reg_src_rsp_valid[RegSrcReserved])
  else $error("dl_cluster: register response to an idle requester");

  for (genvar c = 0; c < NumCores; c++) begin : gen_slot_assert
    // The clock-gate enable of every core and the terms it comes from are known out of reset.
    logic [2:0] gate_terms;
    assign gate_terms = {gen_slot[c].sleep, gen_slot[c].wake, core_in[c].clock_en};
    assert property (@(posedge clk_core_i) disable iff (!rst_core_n) !$isunknown(gate_terms))
    else $error("dl_cluster: core %0d sleep, wake or clock enable unknown out of reset", c);
    // A helper's slot is idle: nothing enters its L0 or leaves its data router.
    assert property (@(posedge clk_core_i) disable iff (!rst_core_n)
                     core_helper[c] |-> !fetch_req_valid[c] && !fetch_kill[c] && !icache_flush[c]
                                        && !spm_req_valid[c])
    else $error("dl_cluster: slot %0d of a helper core is not idle", c);
  end
`endif

endmodule
