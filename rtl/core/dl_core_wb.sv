// dl_core_wb: the WB stage of dl_core: commit point. Takes load data from the data response,
// writes the register file (two ports, slot 1 younger), executes the CSR instruction, and takes
// exceptions, interrupts and debug entry precisely. Keeps the PC of the next instruction to
// commit (next_pc), the registered redirect to the front end and the commit trace.
// Order in one cycle: slot 0 traps, or commits and then slot 1 traps or commits. An interrupt or
// a halt request is taken at the oldest instruction with no access sent at or behind it (slot 0,
// or slot 1 after a committing access in slot 0), or with an empty WB at next_pc, flushing
// everything younger. A WB that holds a granted access waits for its response (blocking
// accesses); hold_i freezes the stage.
// Latency: commits in the cycle the instruction is in WB; redirect and icache_flush_o leave
// from registers one cycle later.
module dl_core_wb
  import dl_core_pkg::*;
  import dl_core_backend_pkg::*;
#(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload,
  parameter type data_rsp_t = dl_pkg::dl_data_rsp_t,
  parameter type trace_t = dl_pkg::dl_trace_t
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          clear_i,
  input  logic                          hold_i,
  input  logic             [31:0]       boot_addr_i,
  // MEM/WB register and data response
  input  mem_instr_t       [ 1:0]       wb_instr_i,
  input  logic                          data_rsp_valid_i,
  input  data_rsp_t                     data_rsp_i,
  // control
  output logic                          wb_stall_o,
  output logic                          flush_o,
  // register file write
  output logic             [ 1:0]       rf_we_o,
  output logic             [ 1:0][ 4:0] rf_waddr_o,
  output logic             [ 1:0][31:0] rf_wdata_o,
  // CSR instruction
  output csr_acc_t                      csr_acc_o,
  input  logic             [31:0]       csr_rdata_i,
  input  logic                          csr_hit_i,
  input  logic                          csr_denied_i,
  input  dl_pkg::dl_priv_e              priv_i,
  // trap entry and return
  output logic                          trap_o,
  output logic             [31:0]       trap_cause_o,
  output logic             [31:0]       trap_epc_o,
  output logic             [31:0]       trap_tval_o,
  input  logic             [31:0]       trap_vector_i,
  output logic                          mret_o,
  input  logic             [31:0]       mepc_i,
  // counters
  output logic             [ 1:0]       retire_o,
  output logic                          ev_load_o,
  output logic                          ev_store_o,
  // interrupts and debug
  input  logic                          irq_req_i,
  input  logic             [ 4:0]       irq_cause_i,
  input  logic                          irq_wake_i,
  input  logic                          debug_mode_i,
  input  logic                          halt_req_i,
  input  logic                          step_active_i,
  input  logic                          step_enter_i,
  input  logic                          resume_i,
  input  logic             [31:0]       dpc_i,
  output logic                          debug_enter_o,
  output dbg_cause_e                    debug_cause_o,
  output logic             [31:0]       debug_pc_o,
  // restore
  input  logic                          restore_pc_we_i,
  input  logic             [31:0]       restore_pc_i,
  // redirect
  input  logic                          ex_redirect_valid_i,
  input  logic             [31:0]       ex_redirect_pc_i,
  output redirect_t                     redirect_o,
  output logic                          icache_flush_o,
  output logic                          sleep_o,
  // next instruction to commit: now and after this cycle
  output logic             [31:0]       next_pc_o,
  output logic             [31:0]       next_pc_next_o,
  // an instruction whose access was granted and not cancelled leaves WB (commit or its trap)
  output logic                          mem_retire_o,
  // commit trace
  output trace_t           [ 1:0]       trace_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_wb: invalid configuration");
  end

  localparam logic [31:0] IrqCauseBit = 32'h8000_0000;

  // ---------------------------------------------------------------------------------------------
  // Response wait and exceptions of the two slots
  // ---------------------------------------------------------------------------------------------

  logic [1:0] sent;
  logic       rsp_wait;
  logic       stall;
  assign sent[0]  = wb_instr_i[0].valid && wb_instr_i[0].sent;
  assign sent[1]  = wb_instr_i[1].valid && wb_instr_i[1].sent;
  assign rsp_wait = (|sent) && !data_rsp_valid_i;
  assign stall    = hold_i || rsp_wait;
  assign wb_stall_o = stall;

  logic csr_illegal;
  assign csr_illegal = !csr_hit_i || csr_denied_i ||
                       ((priv_i == dl_pkg::PrivUser) && (wb_instr_i[0].csr_addr[9:8] != 2'b00)) ||
                       (wb_instr_i[0].csr_write && (wb_instr_i[0].csr_addr[11:10] == 2'b11));

  logic [1:0]                exc;
  logic [1:0][CauseBits-1:0] cause;
  logic [1:0][         31:0] tval;
  logic [1:0]                exc_debug;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      exc[s]       = wb_instr_i[s].exc;
      cause[s]     = wb_instr_i[s].cause;
      tval[s]      = wb_instr_i[s].tval;
      exc_debug[s] = wb_instr_i[s].exc_debug;
      if (!wb_instr_i[s].exc && sent[s] && data_rsp_i.err) begin
        exc[s] = 1'b1;
        cause[s] = wb_instr_i[s].mem_store ? CauseBits'(ExcStoreAccessFault) :
                                             CauseBits'(ExcLoadAccessFault);
        tval[s] = wb_instr_i[s].addr;
      end
      if (!wb_instr_i[s].exc && (s == 0) && (wb_instr_i[s].unit == UnitCsr) && csr_illegal) begin
        exc[s]   = 1'b1;
        cause[s] = CauseBits'(ExcIllegalInstr);
        tval[s]  = wb_instr_i[s].raw;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Commit, trap and debug-entry decision
  // ---------------------------------------------------------------------------------------------

  logic        next_pc_known_q;
  logic [31:0] next_pc_q;
  logic [31:0] next_pc;
  assign next_pc = next_pc_known_q ? next_pc_q : boot_addr_i;

  logic async_debug;
  logic async_irq;
  logic async;
  assign async_debug = !debug_mode_i && (halt_req_i || step_enter_i);
  assign async_irq   = !debug_mode_i && !step_active_i && irq_req_i;
  assign async       = async_debug || async_irq;

  logic       [ 1:0] commit;
  logic       [ 1:0] trap_slot;  // exception shown in the trace
  logic              ev_trap;
  logic              ev_debug;
  logic       [31:0] ev_cause;
  logic       [31:0] ev_epc;
  logic       [31:0] ev_tval;
  dbg_cause_e        ev_dbg_cause;

  always_comb begin
    commit       = '0;
    trap_slot    = '0;
    ev_trap      = 1'b0;
    ev_debug     = 1'b0;
    ev_cause     = '0;
    ev_epc       = next_pc;
    ev_tval      = '0;
    ev_dbg_cause = halt_req_i ? DbgCauseHaltReq : DbgCauseStep;
    if (!stall) begin
      if (wb_instr_i[0].valid) begin
        if (async && !sent[0] && !sent[1]) begin
          // asynchronous event before slot 0
          ev_epc = wb_instr_i[0].pc;
          if (async_debug) begin
            ev_debug = 1'b1;
            if (exc[0] && exc_debug[0]) ev_dbg_cause = dbg_cause_e'(cause[0][2:0]);
          end else begin
            ev_trap  = 1'b1;
            ev_cause = IrqCauseBit | 32'(irq_cause_i);
          end
        end else if (exc[0]) begin
          ev_epc = wb_instr_i[0].pc;
          if (exc_debug[0]) begin
            ev_debug     = 1'b1;
            ev_dbg_cause = dbg_cause_e'(cause[0][2:0]);
          end else begin
            ev_trap      = 1'b1;
            trap_slot[0] = 1'b1;
            ev_cause     = 32'(cause[0]);
            ev_tval      = tval[0];
          end
        end else begin
          commit[0] = 1'b1;
          if (wb_instr_i[1].valid) begin
            ev_epc = wb_instr_i[1].pc;
            if (async && sent[0]) begin
              if (async_debug) begin
                ev_debug = 1'b1;
                if (exc[1] && exc_debug[1]) ev_dbg_cause = dbg_cause_e'(cause[1][2:0]);
              end else begin
                ev_trap  = 1'b1;
                ev_cause = IrqCauseBit | 32'(irq_cause_i);
              end
            end else if (exc[1]) begin
              if (exc_debug[1]) begin
                ev_debug     = 1'b1;
                ev_dbg_cause = dbg_cause_e'(cause[1][2:0]);
              end else begin
                ev_trap      = 1'b1;
                trap_slot[1] = 1'b1;
                ev_cause     = 32'(cause[1]);
                ev_tval      = tval[1];
              end
            end else begin
              commit[1] = 1'b1;
            end
          end
        end
      end else if (async) begin
        // empty WB: the event is taken before the next instruction to commit
        if (async_debug) begin
          ev_debug = 1'b1;
        end else begin
          ev_trap  = 1'b1;
          ev_cause = IrqCauseBit | 32'(irq_cause_i);
        end
      end
    end
  end

  // Serializing instructions commit alone in slot 0.
  logic commit_mret;
  logic commit_fencei;
  logic commit_wfi;
  logic commit_csr;
  assign commit_mret   = commit[0] && (wb_instr_i[0].unit == UnitSys) &&
                         (wb_instr_i[0].sys_op == SysMret);
  assign commit_fencei = commit[0] && (wb_instr_i[0].unit == UnitSys) &&
                         (wb_instr_i[0].sys_op == SysFencei);
  assign commit_wfi    = commit[0] && (wb_instr_i[0].unit == UnitSys) &&
                         (wb_instr_i[0].sys_op == SysWfi);
  assign commit_csr = commit[0] && (wb_instr_i[0].unit == UnitCsr);

  assign flush_o = ev_trap || ev_debug || commit_mret || commit_fencei;

  assign trap_o = ev_trap;
  assign trap_cause_o = ev_cause;
  assign trap_epc_o = ev_epc;
  assign trap_tval_o = ev_tval;
  assign mret_o = commit_mret;
  assign debug_enter_o = ev_debug;
  assign debug_cause_o = ev_dbg_cause;
  assign debug_pc_o = ev_epc;
  assign retire_o = 2'(commit[0]) + 2'(commit[1]);

  // The access of a sent instruction left the core unless the PMP cancelled it (then it traps
  // with an access fault, and the cancel kept it from the recovery unit's replay log).
  logic [1:0] performed;
  assign performed[0] = sent[0] && !wb_instr_i[0].pmp_deny;
  assign performed[1] = sent[1] && !wb_instr_i[1].pmp_deny;
  assign mem_retire_o = (performed[0] && (commit[0] || trap_slot[0])) ||
                        (performed[1] && (commit[1] || trap_slot[1]));

  // ---------------------------------------------------------------------------------------------
  // CSR instruction
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    csr_acc_o      = '0;
    csr_acc_o.addr = wb_instr_i[0].csr_addr;
    csr_acc_o.we   = commit_csr && wb_instr_i[0].csr_write;
    case (wb_instr_i[0].csr_op)
      CsrRs:   csr_acc_o.wdata = csr_rdata_i | wb_instr_i[0].result;
      CsrRc:   csr_acc_o.wdata = csr_rdata_i & ~wb_instr_i[0].result;
      default: csr_acc_o.wdata = wb_instr_i[0].result;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Register write
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      rf_we_o[s]    = commit[s] && wb_instr_i[s].writes_rd;
      rf_waddr_o[s] = wb_instr_i[s].rd;
      if (wb_instr_i[s].mem_load) begin
        rf_wdata_o[s] = load_value(
          wb_instr_i[s].addr[1:0],
          wb_instr_i[s].mem_size,
          wb_instr_i[s].mem_unsigned,
          wb_instr_i[s].amo,
          data_rsp_i.rdata
        );
      end else if (wb_instr_i[s].unit == UnitCsr) begin
        rf_wdata_o[s] = csr_rdata_i;
      end else begin
        rf_wdata_o[s] = wb_instr_i[s].result;
      end
    end
  end

  assign ev_load_o  = (commit[0] && wb_instr_i[0].mem_load && !wb_instr_i[0].mem_store) ||
                      (commit[1] && wb_instr_i[1].mem_load && !wb_instr_i[1].mem_store);
  assign ev_store_o = (commit[0] && wb_instr_i[0].mem_store) ||
                      (commit[1] && wb_instr_i[1].mem_store);

  // ---------------------------------------------------------------------------------------------
  // Next PC, redirect, sleep, restore
  // ---------------------------------------------------------------------------------------------

  // A restored PC is sent to the front end at once, while the core is still held, so that the
  // first fetch after the release is the restored one.
  logic restore_redirect;
  assign restore_redirect = hold_i && restore_pc_we_i && !clear_i;

  logic [31:0] next_pc_d;
  logic        next_pc_we;
  always_comb begin
    next_pc_we = 1'b1;
    next_pc_d  = next_pc;
    if (hold_i && restore_pc_we_i) begin
      next_pc_d = restore_pc_i;
    end else if (ev_trap) begin
      next_pc_d = trap_vector_i;
    end else if (ev_debug) begin
      next_pc_d = ev_epc;
    end else if (commit_mret) begin
      next_pc_d = mepc_i;
    end else if (commit[1]) begin
      next_pc_d = wb_instr_i[1].next_pc;
    end else if (commit[0]) begin
      next_pc_d = wb_instr_i[0].next_pc;
    end else if (resume_i) begin
      next_pc_d = dpc_i;
    end else begin
      next_pc_we = 1'b0;
    end
  end
  assign next_pc_o      = next_pc;
  assign next_pc_next_o = next_pc_d;

  redirect_t redirect_d;
  always_comb begin
    redirect_d       = '0;
    redirect_d.valid = flush_o || resume_i || restore_redirect;
    if (restore_redirect) begin
      redirect_d.pc = restore_pc_i;
    end else if (ev_trap) begin
      redirect_d.pc = trap_vector_i;
    end else if (ev_debug) begin
      redirect_d.pc = ev_epc;
    end else if (commit_mret) begin
      redirect_d.pc = mepc_i;
    end else if (commit_fencei) begin
      redirect_d.pc = wb_instr_i[0].next_pc;
    end else if (resume_i) begin
      redirect_d.pc = dpc_i;
    end else begin
      redirect_d.pc = next_pc;
    end
  end

  redirect_t redirect_q;
  logic      icache_flush_q;
  logic      sleep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_pc_known_q <= 1'b0;
      redirect_q      <= '0;
      icache_flush_q  <= 1'b0;
      sleep_q         <= 1'b0;
    end else if (clear_i) begin
      next_pc_known_q <= 1'b0;
      redirect_q      <= '0;
      icache_flush_q  <= 1'b0;
      sleep_q         <= 1'b0;
    end else begin
      if (next_pc_we) next_pc_known_q <= 1'b1;
      redirect_q     <= redirect_d;
      icache_flush_q <= commit_fencei;
      if (commit_wfi) begin
        sleep_q <= 1'b1;
      end else if (irq_wake_i || halt_req_i || ev_debug || ev_trap) begin
        sleep_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_pc_we) next_pc_q <= next_pc_d;
  end

  always_comb begin
    redirect_o = redirect_q;
    if (!redirect_q.valid) begin
      redirect_o.valid = ex_redirect_valid_i;
      redirect_o.pc    = ex_redirect_valid_i ? ex_redirect_pc_i : '0;
    end
  end
  assign icache_flush_o = icache_flush_q;
  assign sleep_o        = sleep_q;

  // ---------------------------------------------------------------------------------------------
  // Commit trace
  // ---------------------------------------------------------------------------------------------

  function automatic logic [31:0] amo_result(input dl_pkg::dl_amo_e amo, input logic [31:0] old,
                                             input logic [31:0] src);
    logic [31:0] value;
    case (amo)
      dl_pkg::AmoAdd:  value = old + src;
      dl_pkg::AmoXor:  value = old ^ src;
      dl_pkg::AmoAnd:  value = old & src;
      dl_pkg::AmoOr:   value = old | src;
      dl_pkg::AmoMin:  value = ($signed(old) < $signed(src)) ? old : src;
      dl_pkg::AmoMax:  value = ($signed(old) > $signed(src)) ? old : src;
      dl_pkg::AmoMinu: value = (old < src) ? old : src;
      dl_pkg::AmoMaxu: value = (old > src) ? old : src;
      default:         value = src;  // swap, SC, plain store
    endcase
    return value;
  endfunction

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      // verilator lint_off UNUSEDSIGNAL
      mem_instr_t i;  // the fields that the trace shows
      // verilator lint_on UNUSEDSIGNAL
      logic       writes_mem;
      i          = wb_instr_i[s];
      writes_mem = i.mem_store && ((i.amo != dl_pkg::AmoSc) || (data_rsp_i.rdata == '0));
      trace_o[s] = '0;
      if (commit[s] || trap_slot[s]) begin
        trace_o[s].valid      = 1'b1;
        trace_o[s].pc         = i.pc;
        trace_o[s].insn       = i.raw;
        trace_o[s].compressed = i.compressed;
        trace_o[s].priv       = priv_i;
        trace_o[s].trap       = trap_slot[s];
        trace_o[s].cause      = trap_slot[s] ? 32'(cause[s]) : '0;
        if (commit[s]) begin
          trace_o[s].rd_we    = rf_we_o[s];
          trace_o[s].rd       = rf_we_o[s] ? i.rd : '0;
          trace_o[s].rd_wdata = rf_we_o[s] ? rf_wdata_o[s] : '0;
          if (writes_mem) begin
            trace_o[s].mem_we    = 1'b1;
            trace_o[s].mem_addr  = i.addr;
            trace_o[s].mem_wdata = amo_result(i.amo, data_rsp_i.rdata, i.store_data);
            trace_o[s].mem_be    = i.be;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // An instruction whose access was granted leaves WB only by its commit or its own trap, never
  // by an interrupt, a halt or a step entry taken in its place (the recovery unit's replay log
  // retires its entry by mem_retire_o; a re-execution would perform the access twice).
  for (genvar s = 0; s < 2; s++) begin : gen_sent_leaves
    a_sent_commits_or_traps :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sent[s] && !stall && !clear_i |-> commit[s] || trap_slot[s]);
  end
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&sent));
  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_instr_i[1].valid |-> wb_instr_i[0].valid);
  // A scratchpad access answers in the cycle after its grant.
  a_spm_rsp_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|sent) && !((sent[0] && wb_instr_i[0].blocking) || (sent[1] && wb_instr_i[1].blocking))
      && !hold_i |-> data_rsp_valid_i);
`endif

endmodule
