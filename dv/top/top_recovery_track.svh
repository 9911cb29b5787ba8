// top_recovery_track: the test bench's view of one group's rapid recovery (architecture, Commit,
// backup and rollback; unit interfaces, Redundancy and recovery), written from those documents:
// a mismatch in cycle t freezes the backup set before the report of cycle t, so the state that
// the rollback restores is the state after the commits of cycles up to t - 2 (their reports,
// cycles up to t - 1, passed the compare). From the mismatch on the group is held; every member
// is cleared in the same cycle (a clear restarts the restore: a second mismatch during
// recovery); restore writes come only while held and after a clear, bit-identical to every
// member; they write every register x1 .. x31 with the value Spike's run of the program holds
// there at the rollback point, the PC of Spike's next record and the machine state at least
// once; the hold stays at least one cycle after the last machine-state write. At the release
// the members' commit monitors go back to the rollback record. The figure of the recovery is
// the count of cycles from the mismatch to the first fetch request of the main slot after the
// release.
class top_recovery_track;
  dl_common_tb_pkg::dl_tb_report        rpt;
  int unsigned                          group;
  int unsigned                          main_core;
  logic                          [ 7:0] members;
  bit                                   active;
  longint                               t_mismatch;
  int unsigned                          rollback_idx;
  logic                          [31:0] want_regs      [32];
  logic                          [31:0] want_pc;
  // restore seen since the last clear
  longint                               clear_cycle;
  int unsigned                          clears;
  logic                          [31:0] rf_seen;
  logic                          [31:0] got_regs       [32];
  bit                                   pc_seen;
  logic                          [31:0] got_pc;
  bit                                   csr_seen;
  longint                               last_csr_cycle;
  longint                               release_cycle;
  bit                                   want_fetch;
  // results
  int unsigned                          recoveries;
  longint                               latency        [ $];
  bit                                   outstanding    [ $];

  function new(int unsigned group, dl_common_tb_pkg::dl_tb_report rpt);
    this.group = group;
    this.rpt   = rpt;
    active     = 1'b0;
    recoveries = 0;
    want_fetch = 1'b0;
  endfunction

  // Spike's architectural registers before record idx of a program's trace (crt0 writes every
  // register first, so every register is defined once the program runs).
  static function void spike_regs(dl_core_scoreboard sb, int unsigned idx,
                                  output logic [31:0] regs[32]);
    foreach (regs[r]) regs[r] = '0;
    for (int unsigned i = 0; i < idx && i < sb.expected.size(); i++) begin
      if (!sb.expected[i].trap && sb.expected[i].rd_we && sb.expected[i].rd != 0) begin
        regs[sb.expected[i].rd] = sb.expected[i].rd_wdata;
      end
    end
  endfunction

  // The mismatch of cycle cyc starts a recovery of the group whose main core's monitor is mon;
  // outstanding: an access of the group had left without its response (the figure's target
  // applies only without).
  function void start(longint cyc, int unsigned main_core, logic [7:0] members,
                      top_core_monitor mon, bit outstanding_access);
    if (active) return;
    this.main_core = main_core;
    this.members   = members;
    active         = 1'b1;
    t_mismatch     = cyc;
    rollback_idx   = mon.index_at(cyc - 2);
    spike_regs(mon.sb, rollback_idx, want_regs);
    want_pc       = (rollback_idx < mon.sb.expected.size()) ? mon.sb.expected[rollback_idx].pc : '0;
    clears        = 0;
    clear_cycle   = -1;
    release_cycle = -1;
    want_fetch    = 1'b0;
    outstanding.push_back(outstanding_access);
    restart_restore();
    $display("[cycle %0d] recovery of group %0d: rollback to Spike record %0d, pc %h", cyc, group,
             rollback_idx, want_pc);
  endfunction

  function void restart_restore();
    rf_seen        = '0;
    pc_seen        = 1'b0;
    csr_seen       = 1'b0;
    last_csr_cycle = -1;
  endfunction

  // One cycle of the members' clear and restore inputs (the test bench's view of the core
  // ports); hold is the main core's hold input.
  function void sample (longint cyc, virtual top_inject_if inj, int unsigned n);
    for (int unsigned c = 0; c < n; c++) begin
      if (!members[c] || c == main_core) continue;
      if (inj.core_clear[c] !== inj.core_clear[main_core]) begin
        rpt.error($sformatf(
                  "cycle %0d: group %0d: clear of core %0d differs from core %0d's",
                  cyc,
                  group,
                  c,
                  main_core
                  ));
      end
      if (inj.restore_valid[c] !== inj.restore_valid[main_core] ||
          (inj.restore_valid[c] === 1'b1 && inj.restore[c] !== inj.restore[main_core])) begin
        rpt.error($sformatf(
                  "cycle %0d: group %0d: restore of core %0d differs from core %0d's",
                  cyc,
                  group,
                  c,
                  main_core
                  ));
      end
    end
    if (!active) begin
      if (inj.core_clear[main_core] === 1'b1 || inj.restore_valid[main_core] === 1'b1) begin
        rpt.error($sformatf("cycle %0d: group %0d: clear or restore outside a recovery", cyc, group
                  ));
      end
      if (want_fetch && inj.slot_out[main_core].fetch_req_valid === 1'b1) begin
        latency.push_back(cyc - t_mismatch);
        want_fetch = 1'b0;
        $display(
          "[cycle %0d] group %0d: first fetch after the recovery, %0d cycles after the mismatch",
          cyc, group, cyc - t_mismatch);
      end
      return;
    end
    if (inj.core_clear[main_core] === 1'b1) begin
      if (inj.core_hold[main_core] !== 1'b1) begin
        rpt.error($sformatf("cycle %0d: group %0d cleared while not held", cyc, group));
      end
      clears++;
      clear_cycle = cyc;
      restart_restore();
    end
    if (inj.restore_valid[main_core] === 1'b1) begin
      dl_pkg::dl_restore_t r;
      r = inj.restore[main_core];
      if (inj.core_hold[main_core] !== 1'b1 || clear_cycle < 0) begin
        rpt.error($sformatf(
                  "cycle %0d: group %0d: restore write while not held or before a clear", cyc, group
                  ));
      end
      for (int w = 0; w < 2; w++) begin
        if (r.rf_we[w]) begin
          rf_seen[r.rf_waddr[w]]  = 1'b1;
          got_regs[r.rf_waddr[w]] = r.rf_wdata[w];
        end
      end
      if (r.pc_we) begin
        pc_seen = 1'b1;
        got_pc  = r.pc;
      end
      if (r.csr_we) begin
        csr_seen       = 1'b1;
        last_csr_cycle = cyc;
      end
    end
    if (inj.core_hold[main_core] === 1'b0 && cyc > t_mismatch + 1) finish_recovery(cyc);
  endfunction

  // The release: the restore was complete and held on after the last machine-state write.
  function void finish_recovery(longint cyc);
    active        = 1'b0;
    release_cycle = cyc;
    recoveries++;
    want_fetch = 1'b1;
    rpt.check(clears > 0, $sformatf("group %0d released without a clear", group));
    rpt.check(
      pc_seen && got_pc === want_pc, $sformatf(
      "group %0d: restored pc %h (written %0d), Spike's next pc %h", group, got_pc, pc_seen, want_pc
      ));
    rpt.check(csr_seen && last_csr_cycle < cyc, $sformatf(
              "group %0d: machine state written %0d, last at %0d, released at %0d",
              group,
              csr_seen,
              last_csr_cycle,
              cyc
              ));
    for (int r = 1; r < 32; r++) begin
      rpt.check(rf_seen[r] && got_regs[r] === want_regs[r], $sformatf(
                "group %0d: restored x%0d = %h (written %0d), Spike holds %h",
                group,
                r,
                got_regs[r],
                rf_seen[r],
                want_regs[r]
                ));
    end
    $display("[cycle %0d] group %0d released, %0d cycles after the mismatch, %0d clears", cyc,
             group, cyc - t_mismatch, clears);
  endfunction
endclass
