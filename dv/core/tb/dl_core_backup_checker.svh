// dl_core_backup_checker: checks the state-backup port against the commit trace every cycle and
// keeps the shadow state a recovery unit would hold. The report is registered (unit interfaces,
// Redundancy and recovery, Backup report timing): the report of cycle t describes the commits
// of cycle t - 1.
//   - backup_o.rf_we/waddr/wdata: the register writes of the cycle before, in order, equal the
//     trace's (writes to x0 are left out on both sides);
//   - backup_o.next_pc: the first commit of a cycle is at the next_pc reported in that cycle
//     (after a trap, mret or interrupt too; not checked after a cycle in debug mode or held);
//   - backup_o.mem_retire: a replay log as the recovery unit keeps it, one entry per granted,
//     not cancelled access (with the error bit of its response, from the data agent) and one
//     retirement per mem_retire; a retirement needs an entry, and the commits of the cycle
//     before must hold its instruction: a committed load, store or AMO, or for an error
//     response a load or store access fault; a committed load, store or AMO always retires
//     one. A clear empties the log (the core forgets what the recovery unit would replay).
// shadow_* is the state of the last report with the Spike record index and the count of
// committed memory writes that belong to it (the commits up to the cycle before).
class dl_core_backup_checker;

  localparam int unsigned MaxLogEntries = 3;

  virtual dl_core_tb_if                 vif;
  dl_common_tb_pkg::dl_tb_report        report;
  dl_core_commit_monitor                commits;
  dl_core_scoreboard                    scoreboard;
  dl_core_data_agent                    data;
  logic                          [31:0] shadow_rf      [32];
  dl_pkg::dl_csr_state_t                shadow_csr;
  logic                          [31:0] shadow_next_pc;
  int unsigned                          shadow_index;
  int unsigned                          shadow_writes;
  bit                                   next_pc_known;
  bit                                   enabled;
  dl_core_commit_rec                    prev_commits   [$];
  int unsigned                          prev_index;
  int unsigned                          prev_writes;
  bit                                   log_err        [$];
  int unsigned                          retirements;

  function new(virtual dl_core_tb_if vif, dl_common_tb_pkg::dl_tb_report report,
               dl_core_commit_monitor commits, dl_core_scoreboard scoreboard,
               dl_core_data_agent data);
    this.vif        = vif;
    this.report     = report;
    this.commits    = commits;
    this.scoreboard = scoreboard;
    this.data       = data;
    enabled         = 1'b1;
    foreach (shadow_rf[i]) shadow_rf[i] = '0;
    next_pc_known = 1'b0;
    prev_index    = 0;
    prev_writes   = 0;
    shadow_index  = 0;
    shadow_writes = 0;
    retirements   = 0;
  endfunction

  // Load, store, AMO, LR or SC, 32-bit or compressed.
  static function bit is_mem(dl_core_commit_rec rec);
    logic [6:0] opcode;
    logic [2:0] funct3;
    if (rec.compressed()) begin
      funct3 = rec.insn[15:13];
      // c.lw, c.sw (quadrant 0); c.lwsp, c.swsp (quadrant 2)
      return ((rec.insn[1:0] == 2'b00) && ((funct3 == 3'b010) || (funct3 == 3'b110))) ||
             ((rec.insn[1:0] == 2'b10) && ((funct3 == 3'b010) || (funct3 == 3'b110)));
    end
    opcode = rec.insn[6:0];
    return (opcode == 7'h03) || (opcode == 7'h23) || (opcode == 7'h2F);
  endfunction

  // The replay-log part: entries from this cycle's grants, retirements from this report.
  function void check_mem_retire(longint cycle, dl_pkg::dl_backup_t b);
    bit committed_mem;
    bit faulted_mem;
    bit err;
    committed_mem = 1'b0;
    faulted_mem   = 1'b0;
    foreach (prev_commits[i]) begin
      if (!prev_commits[i].trap && is_mem(prev_commits[i])) committed_mem = 1'b1;
      if (prev_commits[i].trap && ((prev_commits[i].cause == 32'd5) ||
                                   (prev_commits[i].cause == 32'd7)))
        faulted_mem = 1'b1;
    end
    if (b.mem_retire === 1'b1) begin
      retirements++;
      if (log_err.size() == 0) begin
        report.error($sformatf("cycle %0d: mem_retire with no access outstanding", cycle));
      end else begin
        err = log_err.pop_front();
        if (err && !faulted_mem)
          report.error($sformatf(
                       "cycle %0d: mem_retire of an error response, no access fault before",
                       cycle));
        if (!err && !committed_mem)
          report.error($sformatf(
                       "cycle %0d: mem_retire, but no load, store or AMO committed before",
                       cycle));
      end
    end else begin
      if (!(b.mem_retire === 1'b0))
        report.error($sformatf("cycle %0d: mem_retire is %b", cycle, b.mem_retire));
      if (committed_mem)
        report.error($sformatf(
                     "cycle %0d: a load, store or AMO committed in the cycle before, no mem_retire",
                     cycle));
    end
    if (vif.clear === 1'b1) log_err.delete();
    if (data.performed) log_err.push_back(data.performed_err);
    if (!(log_err.size() <= MaxLogEntries))
      report.error($sformatf(
                   "cycle %0d: %0d accesses performed and not retired", cycle, log_err.size()));
  endfunction

  function void sample (longint cycle);
    dl_pkg::dl_backup_t        b;
    logic               [ 4:0] want_rd [$];
    logic               [31:0] want_val[$];
    logic               [ 4:0] got_rd  [$];
    logic               [31:0] got_val [$];
    if (!vif.rst_ni) begin
      prev_commits.delete();
      log_err.delete();
      return;
    end
    b = vif.backup;
    if (enabled) begin
      foreach (prev_commits[i]) begin
        if (prev_commits[i].rd_we && (prev_commits[i].rd != 0)) begin
          want_rd.push_back(prev_commits[i].rd);
          want_val.push_back(prev_commits[i].rd_wdata);
        end
      end
      for (int s = 0; s < 2; s++) begin
        if ((b.rf_we[s] === 1'b1) && (b.rf_waddr[s] != 0)) begin
          got_rd.push_back(b.rf_waddr[s]);
          got_val.push_back(b.rf_wdata[s]);
          shadow_rf[b.rf_waddr[s]] = b.rf_wdata[s];
        end
      end
      if (!(want_rd.size() == got_rd.size()))
        report.error($sformatf(
                     "cycle %0d: %0d register writes on the backup port, %0d in the trace before",
                     cycle,
                     got_rd.size(),
                     want_rd.size()
                     ));
      if (want_rd.size() == got_rd.size()) begin
        foreach (want_rd[i]) begin
          if (!((want_rd[i] == got_rd[i]) && (want_val[i] == got_val[i])))
            report.error($sformatf(
                         "cycle %0d: backup write x%0d=%h, trace x%0d=%h",
                         cycle,
                         got_rd[i],
                         got_val[i],
                         want_rd[i],
                         want_val[i]
                         ));
        end
      end
      if ((commits.this_cycle.size() > 0) && next_pc_known) begin
        if (!(commits.this_cycle[0].pc == b.next_pc))
          report.error($sformatf(
                       "cycle %0d: commit at %h, backup next_pc of this cycle %h",
                       cycle,
                       commits.this_cycle[0].pc,
                       b.next_pc
                       ));
      end
      if (!(!$isunknown(b.next_pc)))
        report.error($sformatf("cycle %0d: backup next_pc unknown", cycle));
      check_mem_retire(cycle, b);
      shadow_csr     = b.csr;
      shadow_next_pc = b.next_pc;
      shadow_index   = prev_index;
      shadow_writes  = prev_writes;
    end
    // what the next report describes
    prev_commits  = commits.this_cycle;
    prev_index    = scoreboard.index;
    prev_writes   = commits.mem_writes;
    next_pc_known = (vif.debug_halted !== 1'b1) && !vif.hold && (vif.clear !== 1'b1);
  endfunction

endclass
