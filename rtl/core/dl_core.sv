// dl_core: six-stage in-order dual-issue RV32IMAC_Zicsr_Zifencei_Zba_Zbb core with M and U
// modes, PMP, debug support, state backup/restore and a commit trace.
// Stages: IF, AL (dl_core_frontend), ID/IS (dl_core_issue), EX (dl_core_ex), MEM
// (dl_core_lsu), WB (dl_core_wb); CSR file, debug and triggers beside them.
// Handshakes: fetch port valid/ready with kill; data port valid/gnt with a late cancel, the
// request leaving from the EX/MEM register, scratchpad answers in the cycle after the grant;
// debug register access valid/ready with the response one cycle later.
// Latency: a load's value is used two cycles after a back-to-back consumer would need it
// (two-cycle load-use interlock); a multiply's one cycle after; a mispredict costs the
// registered redirect plus the front-end refill.
// clear_i returns every control flop to its reset state (register file and CSR contents stay);
// hold_i freezes the core: no request leaves, nothing commits; restore_i writes the register
// file, the CSR state and the PC while held, and fetch resumes at that PC on release.
module dl_core #(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload,
  parameter type fetch_req_t = dl_pkg::dl_fetch_req_t,
  parameter type fetch_rsp_t = dl_pkg::dl_fetch_rsp_t,
  parameter type data_req_t = dl_pkg::dl_data_req_t,
  parameter type data_rsp_t = dl_pkg::dl_data_rsp_t,
  parameter type irq_t = dl_pkg::dl_irq_t,
  parameter type dbg_req_t = dl_pkg::dl_dbg_reg_req_t,
  parameter type dbg_rsp_t = dl_pkg::dl_dbg_reg_rsp_t,
  parameter type backup_t = dl_pkg::dl_backup_t,
  parameter type restore_t = dl_pkg::dl_restore_t,
  parameter type trace_t = dl_pkg::dl_trace_t
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  // control
  input  logic              clear_i,              // synchronous clear
  input  logic              hold_i,               // freeze
  input  logic              fetch_enable_i,
  input  logic       [31:0] boot_addr_i,
  input  logic       [31:0] hart_id_i,
  // fetch port
  output logic              fetch_req_valid_o,
  output fetch_req_t        fetch_req_o,
  input  logic              fetch_req_ready_i,
  output logic              fetch_kill_o,
  input  logic              fetch_rsp_valid_i,
  input  fetch_rsp_t        fetch_rsp_i,
  output logic              icache_flush_o,       // fence.i
  // data port
  output logic              data_req_valid_o,
  output data_req_t         data_req_o,
  input  logic              data_gnt_i,
  output logic              data_cancel_o,
  input  logic              data_rsp_valid_i,
  input  data_rsp_t         data_rsp_i,
  // interrupts
  input  irq_t              irq_i,
  // debug
  input  logic              debug_halt_req_i,
  input  logic              debug_resume_req_i,
  output logic              debug_halted_o,
  input  logic              dbg_reg_req_valid_i,
  input  dbg_req_t          dbg_reg_req_i,
  output logic              dbg_reg_req_ready_o,
  output logic              dbg_reg_rsp_valid_o,
  output dbg_rsp_t          dbg_reg_rsp_o,
  // state backup and restore
  output backup_t           backup_o,
  input  logic              restore_valid_i,
  input  restore_t          restore_i,
  // sleep
  output logic              sleep_o,
  output logic              wake_o,
  // commit trace
  output trace_t     [ 1:0] trace_o
);

  import dl_core_pkg::*;
  import dl_core_backend_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Signals between the stages
  // ---------------------------------------------------------------------------------------------

  fe_instr_t             [             1:0]       fe_instr;
  logic                  [             1:0]       issue;  // offered by ID, taken unless ex_stall
  logic                  [             1:0]       issue_taken;
  redirect_t                                      redirect;
  bp_update_t                                     bp_update;
  ex_instr_t             [             1:0]       ex_instr;
  mem_instr_t            [             1:0]       mem_instr;
  mem_instr_t            [             1:0]       mem_next;
  logic                                           div_wait;
  mem_instr_t            [             1:0]       wb_instr;

  logic                                           ex_stall;
  logic                                           ex_kill;
  logic                                           mem_stall;
  logic                                           wb_stall;
  logic                                           flush;
  logic                  [             1:0][31:0] fwd_a;
  logic                  [             1:0][31:0] fwd_b;
  logic                  [            31:0]       mul_result;
  logic                                           ex_redirect_valid;
  logic                  [            31:0]       ex_redirect_pc;

  logic                  [             3:0][ 4:0] issue_raddr;
  logic                  [             3:0][ 4:0] rf_raddr;
  logic                  [             3:0][31:0] rf_rdata;
  logic                  [             1:0]       rf_we;
  logic                  [             1:0][ 4:0] rf_waddr;
  logic                  [             1:0][31:0] rf_wdata;
  logic                  [             1:0]       wb_we;
  logic                  [             1:0][ 4:0] wb_waddr;
  logic                  [             1:0][31:0] wb_wdata;

  dl_pkg::dl_csr_state_t                          csr_state;
  dl_pkg::dl_priv_e                               data_priv;
  csr_acc_t                                       wb_csr_acc;
  csr_acc_t                                       dbg_csr_acc;
  csr_acc_t                                       csr_acc;
  logic                  [            31:0]       csr_rdata_m;
  logic                  [            31:0]       csr_rdata_d;
  logic                  [            31:0]       csr_rdata_t;
  logic                                           csr_hit_m;
  logic                                           csr_hit_d;
  logic                                           csr_hit_t;
  logic                  [            31:0]       csr_rdata;
  logic                                           csr_hit;
  logic                                           csr_denied;

  logic                                           trap;
  logic                  [            31:0]       trap_cause;
  logic                  [            31:0]       trap_epc;
  logic                  [            31:0]       trap_tval;
  logic                  [            31:0]       trap_vector;
  logic                                           mret;
  logic                  [             1:0]       retire;
  logic                                           irq_req;
  logic                  [             4:0]       irq_cause;
  logic                                           irq_wake;

  logic                                           debug_mode;
  logic                                           debug_enter;
  dbg_cause_e                                     debug_cause;
  logic                  [            31:0]       debug_pc;
  logic                                           resume;
  dl_pkg::dl_priv_e                               resume_priv;
  logic                  [            31:0]       dpc;
  logic                                           ebreakm;
  logic                                           ebreaku;
  logic                                           step_active;
  logic                                           single_only;
  logic                                           issue_block;
  logic                                           step_enter;
  logic                                           pipe_empty;
  logic                  [             4:0]       dbg_gpr_raddr;
  logic                                           dbg_gpr_we;
  logic                  [             4:0]       dbg_gpr_waddr;
  logic                  [            31:0]       dbg_gpr_wdata;

  logic                  [             1:0]       trig_exec_hit;
  logic                  [             1:0]       trig_exec_debug;
  logic                  [            31:0]       trig_addr;
  logic                                           trig_load;
  logic                                           trig_store;
  logic                                           trig_data_hit;
  logic                                           trig_data_debug;

  logic                                           sleep;
  logic                                           issue_allow;
  logic                                           serialize_busy;
  logic                  [            31:0]       next_pc_next;
  logic                  [            31:0]       next_pc_unused;
  logic                                           mem_retire;

  logic                                           ev_load_use;
  logic                                           ev_fetch_miss;
  logic                                           ev_divider;
  logic                                           ev_mispredict;
  logic                                           ev_grant_wait;
  logic                                           ev_load;
  logic                                           ev_store;
  logic                                           refill_after_mispredict_q;
  logic                  [NumHpmEvents-1:0]       hpm_events;
  logic                  [NumHpmEvents-1:0]       hpm_events_q;

  // ---------------------------------------------------------------------------------------------
  // Front end: IF and AL
  // ---------------------------------------------------------------------------------------------

  dl_core_frontend #(
    .Cfg        (Cfg),
    .fetch_req_t(fetch_req_t),
    .fetch_rsp_t(fetch_rsp_t)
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
    .instr_o          (fe_instr),
    .issue_i          (issue),
    .issue_stall_i    (ex_stall),
    .redirect_i       (redirect),
    .bp_update_i      (bp_update)
  );

  // ---------------------------------------------------------------------------------------------
  // ID/IS
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    serialize_busy = 1'b0;
    pipe_empty     = 1'b1;
    for (int s = 0; s < 2; s++) begin
      serialize_busy |= (mem_instr[s].valid && mem_instr[s].serialize) ||
                        (wb_instr[s].valid && wb_instr[s].serialize);
      pipe_empty &= !ex_instr[s].valid && !mem_instr[s].valid && !wb_instr[s].valid;
    end
  end

  // The front end's instructions are stale while a redirect is on its way to it.
  assign issue_allow = !hold_i && !clear_i && !debug_mode && !sleep && !redirect.valid &&
                       !issue_block;

  dl_core_issue #(
    .Cfg(Cfg)
  ) u_issue (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear_i),
    .fe_instr_i       (fe_instr),
    .issue_o          (issue),
    .issue_allow_i    (issue_allow),
    .single_only_i    (single_only),
    .ex_stall_i       (ex_stall),
    .flush_i          (flush),
    .ex_kill_i        (ex_kill),
    .serialize_busy_i (serialize_busy),
    .ex_fwd_a_i       (fwd_a),
    .ex_fwd_b_i       (fwd_b),
    .mem_instr_i      (mem_instr),
    .rf_raddr_o       (issue_raddr),
    .rf_rdata_i       (rf_rdata),
    .wb_we_i          (wb_we),
    .wb_waddr_i       (wb_waddr),
    .wb_wdata_i       (wb_wdata),
    .priv_i           (csr_state.priv),
    .pmpcfg_i         (csr_state.pmpcfg),
    .pmpaddr_i        (csr_state.pmpaddr),
    .trig_exec_hit_i  (trig_exec_hit),
    .trig_exec_debug_i(trig_exec_debug),
    .ex_instr_o       (ex_instr),
    .ev_load_use_o    (ev_load_use),
    .ev_fetch_miss_o  (ev_fetch_miss)
  );

  // The late stall (from the scratchpad grant) is applied last; what follows it here is one or
  // two gates in front of a register.
  assign issue_taken = ex_stall ? 2'b00 : issue;

  // Register file: read port 0 serves the debug module while halted; the restore port, then
  // the debug module, then WB own write port 0.
  always_comb begin
    rf_raddr    = issue_raddr;
    rf_raddr[0] = debug_mode ? dbg_gpr_raddr : issue_raddr[0];
    rf_we       = wb_we;
    rf_waddr    = wb_waddr;
    rf_wdata    = wb_wdata;
    if (restore_valid_i) begin
      rf_we    = restore_i.rf_we;
      rf_waddr = restore_i.rf_waddr;
      rf_wdata = restore_i.rf_wdata;
    end else if (dbg_gpr_we) begin
      rf_we[0]    = 1'b1;
      rf_waddr[0] = dbg_gpr_waddr;
      rf_wdata[0] = dbg_gpr_wdata;
    end
  end

  dl_core_regfile #(
    .NumRead(4)
  ) u_regfile (
    .clk_i  (clk_i),
    .raddr_i(rf_raddr),
    .rdata_o(rf_rdata),
    .we_i   (rf_we),
    .waddr_i(rf_waddr),
    .wdata_i(rf_wdata)
  );

  // ---------------------------------------------------------------------------------------------
  // EX
  // ---------------------------------------------------------------------------------------------

  dl_core_ex #(
    .Cfg(Cfg)
  ) u_ex (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (clear_i),
    .ex_instr_i      (ex_instr),
    .wb_instr_i      (wb_instr),
    .rsp_rdata_i     (data_rsp_i.rdata),
    .mem_stall_i     (mem_stall),
    .flush_i         (flush),
    .ex_stall_o      (ex_stall),
    .ex_kill_o       (ex_kill),
    .fwd_a_o         (fwd_a),
    .fwd_b_o         (fwd_b),
    .priv_i          (csr_state.priv),
    .ebreakm_i       (ebreakm),
    .ebreaku_i       (ebreaku),
    .data_priv_i     (data_priv),
    .pmpcfg_i        (csr_state.pmpcfg),
    .pmpaddr_i       (csr_state.pmpaddr),
    .trig_addr_o     (trig_addr),
    .trig_load_o     (trig_load),
    .trig_store_o    (trig_store),
    .trig_hit_i      (trig_data_hit),
    .trig_debug_i    (trig_data_debug),
    .mul_result_o    (mul_result),
    .mem_instr_o     (mem_instr),
    .mem_next_o      (mem_next),
    .div_wait_o      (div_wait),
    .redirect_valid_o(ex_redirect_valid),
    .redirect_pc_o   (ex_redirect_pc),
    .bp_update_o     (bp_update),
    .ev_divider_o    (ev_divider),
    .ev_mispredict_o (ev_mispredict)
  );

  // ---------------------------------------------------------------------------------------------
  // MEM
  // ---------------------------------------------------------------------------------------------

  dl_core_lsu #(
    .Cfg       (Cfg),
    .data_req_t(data_req_t)
  ) u_lsu (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (clear_i),
    .hold_i          (hold_i),
    .mem_instr_i     (mem_instr),
    .ex_next_i       (mem_next),
    .ex_div_wait_i   (div_wait),
    .mul_result_i    (mul_result),
    .wb_stall_i      (wb_stall),
    .flush_i         (flush),
    .mem_stall_o     (mem_stall),
    .data_req_valid_o(data_req_valid_o),
    .data_req_o      (data_req_o),
    .data_gnt_i      (data_gnt_i),
    .data_cancel_o   (data_cancel_o),
    .data_rsp_valid_i(data_rsp_valid_i),
    .wb_instr_o      (wb_instr),
    .ev_grant_wait_o (ev_grant_wait)
  );

  // ---------------------------------------------------------------------------------------------
  // WB
  // ---------------------------------------------------------------------------------------------

  dl_core_wb #(
    .Cfg       (Cfg),
    .data_rsp_t(data_rsp_t),
    .trace_t   (trace_t)
  ) u_wb (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .clear_i            (clear_i),
    .hold_i             (hold_i),
    .boot_addr_i        (boot_addr_i),
    .wb_instr_i         (wb_instr),
    .data_rsp_valid_i   (data_rsp_valid_i),
    .data_rsp_i         (data_rsp_i),
    .wb_stall_o         (wb_stall),
    .flush_o            (flush),
    .rf_we_o            (wb_we),
    .rf_waddr_o         (wb_waddr),
    .rf_wdata_o         (wb_wdata),
    .csr_acc_o          (wb_csr_acc),
    .csr_rdata_i        (csr_rdata),
    .csr_hit_i          (csr_hit),
    .csr_denied_i       (csr_denied),
    .priv_i             (csr_state.priv),
    .trap_o             (trap),
    .trap_cause_o       (trap_cause),
    .trap_epc_o         (trap_epc),
    .trap_tval_o        (trap_tval),
    .trap_vector_i      (trap_vector),
    .mret_o             (mret),
    .mepc_i             (csr_state.mepc),
    .retire_o           (retire),
    .ev_load_o          (ev_load),
    .ev_store_o         (ev_store),
    .irq_req_i          (irq_req),
    .irq_cause_i        (irq_cause),
    .irq_wake_i         (irq_wake),
    .debug_mode_i       (debug_mode),
    .halt_req_i         (debug_halt_req_i),
    .step_active_i      (step_active),
    .step_enter_i       (step_enter),
    .resume_i           (resume),
    .dpc_i              (dpc),
    .debug_enter_o      (debug_enter),
    .debug_cause_o      (debug_cause),
    .debug_pc_o         (debug_pc),
    .restore_pc_we_i    (restore_valid_i && restore_i.pc_we),
    .restore_pc_i       (restore_i.pc),
    .ex_redirect_valid_i(ex_redirect_valid),
    .ex_redirect_pc_i   (ex_redirect_pc),
    .redirect_o         (redirect),
    .icache_flush_o     (icache_flush_o),
    .sleep_o            (sleep),
    .next_pc_o          (next_pc_unused),
    .next_pc_next_o     (next_pc_next),
    .mem_retire_o       (mem_retire),
    .trace_o            (trace_o)
  );

  // ---------------------------------------------------------------------------------------------
  // CSR file, debug, triggers: one access port (the debug module's while halted)
  // ---------------------------------------------------------------------------------------------

  assign csr_acc   = debug_mode ? dbg_csr_acc : wb_csr_acc;
  assign csr_rdata = csr_rdata_m | csr_rdata_d | csr_rdata_t;
  assign csr_hit   = csr_hit_m || csr_hit_d || csr_hit_t;

  // Cycles from a mispredict until decode issues again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_after_mispredict_q <= 1'b0;
    end else if (clear_i) begin
      refill_after_mispredict_q <= 1'b0;
    end else if (ev_mispredict) begin
      refill_after_mispredict_q <= 1'b1;
    end else if (issue_taken[0]) begin
      refill_after_mispredict_q <= 1'b0;
    end
  end

  always_comb begin
    hpm_events                 = '0;
    hpm_events[HpmLoadUse]     = ev_load_use;
    hpm_events[HpmGrantWait]   = ev_grant_wait || (wb_stall && !hold_i);
    hpm_events[HpmFetchMiss]   = ev_fetch_miss && !refill_after_mispredict_q;
    hpm_events[HpmMispredict]  = refill_after_mispredict_q;
    hpm_events[HpmDivider]     = ev_divider;
    hpm_events[HpmMispredicts] = ev_mispredict;
    hpm_events[HpmLoads]       = ev_load;
    hpm_events[HpmStores]      = ev_store;
  end

  // The events count one cycle late: they come from the stall and commit logic, and the
  // counter increment should not sit behind it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hpm_events_q <= '0;
    end else if (clear_i) begin
      hpm_events_q <= '0;
    end else begin
      hpm_events_q <= hpm_events;
    end
  end

  dl_core_csr #(
    .Cfg(Cfg)
  ) u_csr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .hart_id_i    (hart_id_i),
    .irq_i        (irq_i),
    .acc_i        (csr_acc),
    .acc_rdata_o  (csr_rdata_m),
    .acc_hit_o    (csr_hit_m),
    .acc_denied_o (csr_denied),
    .trap_i       (trap),
    .trap_cause_i (trap_cause),
    .trap_epc_i   (trap_epc),
    .trap_tval_i  (trap_tval),
    .trap_vector_o(trap_vector),
    .mret_i       (mret),
    .resume_i     (resume),
    .resume_priv_i(resume_priv),
    .count_en_i   (!hold_i),
    .retire_i     (retire),
    .events_i     (hpm_events_q),
    .restore_we_i (restore_valid_i && restore_i.csr_we),
    .restore_i    (restore_i.csr),
    .state_o      (csr_state),
    .data_priv_o  (data_priv),
    .irq_req_o    (irq_req),
    .irq_cause_o  (irq_cause),
    .irq_wake_o   (irq_wake)
  );

  dl_core_debug #(
    .dbg_req_t(dbg_req_t),
    .dbg_rsp_t(dbg_rsp_t)
  ) u_debug (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear_i),
    .resume_req_i   (debug_resume_req_i),
    .debug_mode_o   (debug_mode),
    .enter_i        (debug_enter),
    .enter_cause_i  (debug_cause),
    .enter_pc_i     (debug_pc),
    .priv_i         (csr_state.priv),
    .resume_o       (resume),
    .resume_priv_o  (resume_priv),
    .dpc_o          (dpc),
    .ebreakm_o      (ebreakm),
    .ebreaku_o      (ebreaku),
    .step_active_o  (step_active),
    .single_only_o  (single_only),
    .issue_block_o  (issue_block),
    .issued_i       (issue_taken[0] || trap),
    .pipe_empty_i   (pipe_empty),
    .step_enter_o   (step_enter),
    .csr_acc_i      (csr_acc),
    .csr_rdata_o    (csr_rdata_d),
    .csr_hit_o      (csr_hit_d),
    .reg_req_valid_i(dbg_reg_req_valid_i),
    .reg_req_i      (dbg_reg_req_i),
    .reg_req_ready_o(dbg_reg_req_ready_o),
    .reg_rsp_valid_o(dbg_reg_rsp_valid_o),
    .reg_rsp_o      (dbg_reg_rsp_o),
    .gpr_raddr_o    (dbg_gpr_raddr),
    .gpr_rdata_i    (rf_rdata[0]),
    .gpr_we_o       (dbg_gpr_we),
    .gpr_waddr_o    (dbg_gpr_waddr),
    .gpr_wdata_o    (dbg_gpr_wdata),
    .dbg_csr_acc_o  (dbg_csr_acc),
    .dbg_csr_rdata_i(csr_rdata),
    .dbg_csr_hit_i  (csr_hit)
  );

  dl_core_trigger #(
    .Cfg(Cfg)
  ) u_trigger (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear_i),
    .debug_mode_i(debug_mode),
    .priv_i      (csr_state.priv),
    .csr_acc_i   (csr_acc),
    .csr_rdata_o (csr_rdata_t),
    .csr_hit_o   (csr_hit_t),
    .exec_pc_i   ({fe_instr[1].pc, fe_instr[0].pc}),
    .exec_hit_o  (trig_exec_hit),
    .exec_debug_o(trig_exec_debug),
    .data_addr_i (trig_addr),
    .data_load_i (trig_load),
    .data_store_i(trig_store),
    .data_hit_o  (trig_data_hit),
    .data_debug_o(trig_data_debug)
  );

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  assign debug_halted_o = debug_mode;
  assign sleep_o        = sleep;
  assign wake_o         = irq_wake || debug_halt_req_i;

  // Backup report, registered: in cycle t it describes the commits of cycle t - 1. The register
  // writes, mem_retire and the next PC come from the register below; the machine state after
  // those commits is the CSR state register itself (the counters as a select among registers
  // by their pending increment), so nothing of the commit decision, the load data or an input
  // reaches backup_o in the same cycle. A clear reports no commits and boot_addr_i, the PC
  // that fetch starts from unless a restore sets another.
  logic              backup_mem_retire_q;
  logic [ 1:0]       backup_rf_we_q;
  logic [ 1:0][ 4:0] backup_rf_waddr_q;
  logic [ 1:0][31:0] backup_rf_wdata_q;
  logic [31:0]       backup_next_pc_q;
  logic [ 1:0][ 4:0] backup_rf_waddr_d;
  logic [ 1:0][31:0] backup_rf_wdata_d;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      backup_rf_waddr_d[s] = wb_we[s] ? wb_waddr[s] : '0;
      backup_rf_wdata_d[s] = wb_we[s] ? wb_wdata[s] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backup_mem_retire_q <= 1'b0;
      backup_rf_we_q      <= '0;
      backup_rf_waddr_q   <= '0;
      backup_rf_wdata_q   <= '0;
      backup_next_pc_q    <= '0;
    end else if (clear_i) begin
      backup_mem_retire_q <= 1'b0;
      backup_rf_we_q      <= '0;
      backup_rf_waddr_q   <= '0;
      backup_rf_wdata_q   <= '0;
      backup_next_pc_q    <= boot_addr_i;
    end else begin
      backup_mem_retire_q <= mem_retire;
      backup_rf_we_q      <= wb_we;
      backup_rf_waddr_q   <= backup_rf_waddr_d;
      backup_rf_wdata_q   <= backup_rf_wdata_d;
      backup_next_pc_q    <= next_pc_next;
    end
  end

  always_comb begin
    backup_o            = '0;
    backup_o.mem_retire = backup_mem_retire_q;
    backup_o.rf_we      = backup_rf_we_q;
    backup_o.rf_waddr   = backup_rf_waddr_q;
    backup_o.rf_wdata   = backup_rf_wdata_q;
    backup_o.csr        = csr_state;
    backup_o.next_pc    = backup_next_pc_q;
  end

  logic unused_next_pc;
  assign unused_next_pc = ^next_pc_unused;

`ifndef SYNTHESIS
  // Replay-log balance as the recovery unit keeps it: an entry for every granted, uncancelled
  // access, retired by a report with mem_retire; the core never retires an access it did not
  // perform, and holds at most one in WB, one granted in MEM and one awaiting its report.
  logic [1:0] log_entries_q;
  logic       log_push;
  assign log_push = data_req_valid_o && data_gnt_i && !data_cancel_o;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_entries_q <= '0;
    end else if (clear_i) begin
      log_entries_q <= '0;
    end else begin
      log_entries_q <= log_entries_q + 2'(log_push) - 2'(backup_o.mem_retire);
    end
  end
  a_mem_retire_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      backup_o.mem_retire && !clear_i |-> (log_entries_q != '0));
  a_log_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_entries_q != 2'd3 || !log_push);
  a_restore_only_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_valid_i |-> hold_i);
  a_data_cancel_with_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_cancel_o |-> data_req_valid_o);
  a_issue_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_taken[1] |-> issue_taken[0]);
`endif

endmodule
