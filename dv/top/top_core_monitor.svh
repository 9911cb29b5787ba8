// top_core_monitor: the commit monitor of one core in the cluster. Samples the core's commit
// trace (two slots, slot 0 older) at every falling edge of the core's gated clock, writes the
// core's commit log in Spike's format, and compares each commit with Spike's trace of the same
// program through the core environment's scoreboard (dl_core_scoreboard). The run of the core
// ends at its committed store to tohost ((exit code << 1) | 1).
// One field is not compared: the value that an amoadd.w with rd = x0 writes to the shared AMO
// word, which depends on the other cores' increments while Spike runs one core alone. Its
// address, size and instruction are compared; the shared word's final value is checked by the
// test through the slave port.
// Rollback (rapid recovery): idx_cycle[i] is the cycle of the commit compared with Spike's record
// i, so that a test can find how many records were passed up to a cycle (index_at) and move
// the comparison back to one of them (rollback) when the group re-executes from its backup.
// Between an upset and the rollback that undoes it the comparison is tentative: a commit that
// differs from Spike is remembered (first_bad) instead of failing the run, and the rollback
// must go back to that record or before it; end_tentative without a rollback fails on it.
class top_core_monitor;
  int unsigned                   core;
  virtual top_trace_if           vif;
  virtual top_ctrl_if            ctrl;
  dl_common_tb_pkg::dl_tb_report rpt;
  dl_core_scoreboard             sb;
  logic                   [31:0] tohost;
  logic                   [31:0] shared;
  bit                            done;
  logic                   [31:0] exit_value;
  longint                        done_cycle;
  longint                        retired;
  int unsigned                   masked;
  int                            log_fd;
  longint                        idx_cycle[$];
  int unsigned                   rollbacks;
  bit                            tentative;
  // LR/SC across a recovery: the SC at sc_pc must fail (rd non-zero, no write) once
  // sc_fail_expected is set; that failure stands for Spike's successful record, the program's
  // retry (outside Spike's trace) then performs the write
  logic                  [31:0]  sc_pc;
  bit                            sc_fail_expected;
  int unsigned                   sc_failed;
  // memory instructions among the commits outside Spike's trace (the scoreboard's skip range),
  // and the cycle of each: a rollback takes back those committed after its rollback point (a
  // quiesced triple's majority runs on until its clear, rapid recovery document)
  int unsigned                   skipped_mem;
  longint                        skipped_mem_cycle[$];
  int                            first_bad;
  string                         first_bad_what;

  function new(int unsigned core, virtual top_trace_if vif, virtual top_ctrl_if ctrl,
               logic [31:0] tohost, logic [31:0] shared, string exp_file, string log_file);
    this.core   = core;
    this.vif    = vif;
    this.ctrl   = ctrl;
    this.tohost = tohost;
    this.shared = shared;
    rpt         = new($sformatf("core%0d", core));
    sb          = new(rpt, $sformatf("core%0d", core));
    // no expected trace: a program that Spike cannot run (its commits are not compared)
    if (exp_file != "") sb.load(exp_file);
    log_fd = $fopen(log_file, "w");
    sc_pc  = '0;
    restart();
  endfunction

  // A new run of the program from its entry (after a cluster reset).
  function void restart();
    sb.rewind(0);
    idx_cycle.delete();
    rollbacks = 0;
    tentative = 1'b0;
    first_bad = -1;
    sc_fail_expected = 1'b0;
    sc_failed = 0;
    skipped_mem = 0;
    skipped_mem_cycle.delete();
    done    = 1'b0;
    retired = 0;
    masked  = 0;
    if (log_fd != 0) $fdisplay(log_fd, "# run from reset at cycle %0d", ctrl.cycle);
  endfunction

  // A load, store, AMO, LR or SC (also compressed loads and stores): one data access.
  static function bit is_mem_insn(logic [31:0] w);
    if (w[1:0] == 2'b11) return w[6:0] == 7'h03 || w[6:0] == 7'h23 || w[6:0] == 7'h2f;
    return (w[1:0] == 2'b00 || w[1:0] == 2'b10) && (w[15:13] == 3'b010 || w[15:13] == 3'b110);
  endfunction

  static function bit is_shared_amoadd(dl_core_commit_rec rec);
    // amoadd.w x0, rs2, (rs1): opcode AMO, funct3 010, funct5 00000, rd 0
    return (rec.insn[6:0] == 7'h2f) && (rec.insn[14:12] == 3'b010) && (rec.insn[31:27] == 5'd0)
        && (rec.insn[11:7] == 5'd0);
  endfunction

  function void sample();
    dl_core_commit_rec rec;
    if (vif.rst_ni !== 1'b1) return;
    for (int s = 0; s < 2; s++) begin
      if (vif.trace[s].valid !== 1'b1) begin
        if (vif.trace[s].valid !== 1'b0) begin
          rpt.error($sformatf("cycle %0d: trace slot %0d valid is %b", ctrl.cycle, s,
                              vif.trace[s].valid));
        end
        continue;
      end
      if ($isunknown(vif.trace[s])) begin
        rpt.error($sformatf("cycle %0d: trace slot %0d has unknown bits", ctrl.cycle, s));
      end
      rec = dl_core_commit_rec::from_trace(vif.trace[s], ctrl.cycle);
      if (log_fd != 0) $fdisplay(log_fd, "%s", rec.to_spike());
      if (done) continue;
      if (!rec.trap) retired++;
      if (!rec.trap && (rec.pc >= sb.skip_lo) && (rec.pc < sb.skip_hi) &&
          is_mem_insn(rec.insn)) begin
        skipped_mem++;
        skipped_mem_cycle.push_back(ctrl.cycle);
      end
      if (rec.mem_we && !rec.trap && (rec.mem_addr == shared) && is_shared_amoadd(rec) &&
          (sb.index < sb.expected.size()) && sb.expected[sb.index].mem_we &&
          (sb.expected[sb.index].mem_addr == shared)) begin
        rec.mem_wdata = sb.expected[sb.index].mem_wdata;
        masked++;
      end
      if (sc_pc != '0 && rec.pc == sc_pc && !rec.trap && sc_fail_expected &&
          sb.index < sb.expected.size() && sb.expected[sb.index].pc == sc_pc) begin
        sc_fail_expected = 1'b0;
        if (rec.rd_we && rec.rd_wdata != '0 && !rec.mem_we) begin
          sc_failed++;
          rec = sb.expected[sb.index];
        end else begin
          rpt.error($sformatf("core%0d: cycle %0d: the SC after a recovery succeeded: %s", core,
                              ctrl.cycle, rec.to_spike()));
        end
      end
      if (tentative && sb.enabled && !sb.failed && sb.index < sb.expected.size() &&
          !((rec.pc >= sb.skip_lo) && (rec.pc < sb.skip_hi)) &&
          sb.diff(rec, sb.expected[sb.index]) != "") begin
        if (first_bad < 0) begin
          first_bad      = sb.index;
          first_bad_what = $sformatf("%s (Spike: %s | core: %s)",
                                     sb.diff(rec, sb.expected[sb.index]),
                                     sb.expected[sb.index].to_spike(), rec.to_spike());
        end
        sb.index++;
      end else begin
        sb.compare(rec);
      end
      while (idx_cycle.size() < sb.index) idx_cycle.push_back(ctrl.cycle);
      if (rec.mem_we && !rec.trap && (rec.mem_addr == tohost)) begin
        done       = 1'b1;
        exit_value = rec.mem_wdata;
        done_cycle = ctrl.cycle;
      end
    end
  endfunction

  // Spike records matched by commits in cycles up to cyc.
  function int unsigned index_at(longint cyc);
    int unsigned i;
    i = idx_cycle.size();
    while (i > 0 && idx_cycle[i-1] > cyc) i--;
    return i;
  endfunction

  // Re-execution from Spike's record to_index on (a rollback to the state after the commits
  // before it, those of cycles up to point_cycle): the comparison, the retired count, the exit
  // detection and the memory commits outside Spike's trace after point_cycle go back with it.
  function void rollback(int unsigned to_index, longint point_cycle);
    int unsigned undone;
    if (first_bad >= 0 && first_bad < to_index) begin
      rpt.error($sformatf("core%0d: commit %0d differs from Spike and was not rolled back: %s",
                          core, first_bad, first_bad_what));
    end
    tentative = 1'b0;
    first_bad = -1;
    undone = 0;
    for (int unsigned i = to_index; i < sb.index && i < sb.expected.size(); i++) begin
      if (!sb.expected[i].trap) undone++;
    end
    retired = (retired > undone) ? retired - undone : 0;
    sb.rewind(to_index);
    while (idx_cycle.size() > to_index) void'(idx_cycle.pop_back());
    while (skipped_mem_cycle.size() > 0 && skipped_mem_cycle[$] > point_cycle) begin
      void'(skipped_mem_cycle.pop_back());
      skipped_mem--;
    end
    done = 1'b0;
    rollbacks++;
    if (log_fd != 0) begin
      $fdisplay(log_fd, "# rollback to Spike record %0d at cycle %0d", to_index, ctrl.cycle);
    end
  endfunction

  function void begin_tentative();
    tentative = 1'b1;
  endfunction

  // The upset was not followed by a rollback: every commit since counts.
  function void end_tentative();
    if (first_bad >= 0) begin
      rpt.error($sformatf("core%0d: commit %0d differs from Spike (no rollback followed): %s", core,
                          first_bad, first_bad_what));
    end
    tentative = 1'b0;
    first_bad = -1;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk_i);
      sample();
    end
  endtask

  function void close();
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
  endfunction
endclass
