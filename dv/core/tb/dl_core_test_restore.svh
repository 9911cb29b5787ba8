// dl_core_test_restore: rollback through hold, synchronous clear and the restore port, compared
// with Spike across the rollback.
// At cycle +restore_at (then every +restore_period cycles, +restore_times rounds) the test takes
// the state a recovery unit would hold: the register file shadowed from backup_o's writes, the
// CSR state and next_pc of that cycle, the Spike record and memory-write counts. It lets the
// core run +restore_gap cycles further, holds it (no request may leave and nothing may commit),
// waits until every response is delivered, clears it, rolls the test-bench memory back to the
// captured point, restores x1..x31 two per cycle with the CSR state and the PC, rewinds the Spike
// comparison to the captured record and releases the core. The run must then match Spike to the
// end: every register, CSR and the PC must have been restored.
// With +restore_from_reset (the clear test) the captured state is the one right after reset and
// no PC is restored: fetch must restart at boot_addr_i, and the program runs again from the start.
class dl_core_test_restore extends dl_core_test_base;

  int unsigned restore_at;
  int unsigned restore_gap;
  int unsigned restore_period;
  int unsigned restore_times;
  bit          from_reset;
  int unsigned rounds_done;

  function new(virtual dl_core_tb_if vif, dl_pkg::dl_cfg_t core_cfg, string name);
    super.new(vif, core_cfg, name);
    restore_at     = 2000;
    restore_gap    = 50;
    restore_period = 3000;
    restore_times  = 2;
    from_reset     = name == "clear";
    rounds_done    = 0;
    void'($value$plusargs("restore_at=%d", restore_at));
    void'($value$plusargs("restore_gap=%d", restore_gap));
    void'($value$plusargs("restore_period=%d", restore_period));
    void'($value$plusargs("restore_times=%d", restore_times));
    if ($test$plusargs("restore_from_reset")) from_reset = 1'b1;
  endfunction

  function bit finished();
    return env.tohost.done || (env.cycle >= env.cfg.max_cycles);
  endfunction

  // Cycles of hold: nothing may leave the core and nothing may commit.
  task automatic held_cycles(int unsigned n, string phase);
    for (int unsigned i = 0; i < n; i++) begin
      wait_cycles(1);
      env.report.check(env.vif.fetch_req_valid !== 1'b1, $sformatf(
                       "fetch request (%h) in held cycle %0d (%s)", env.vif.fetch_req.addr, i, phase
                       ));
      env.report.check(env.vif.data_req_valid !== 1'b1, $sformatf(
                       "data request while held (%s)", phase));
      env.report.check(env.commits.this_cycle.size() == 0, $sformatf("commit while held (%s)", phase
                       ));
    end
  endtask

  // After the release the first fetch request is the resume address's block, in the release
  // cycle or the next (the restored PC was sent to the front end while held).
  task automatic check_resume(logic [31:0] pc);
    int unsigned n;
    n = 0;
    do begin
      wait_cycles(1);
      n++;
    end while ((env.vif.fetch_req_valid !== 1'b1) && (n < 2));
    env.report.check((env.vif.fetch_req_valid === 1'b1) && (env.vif.fetch_req.addr ==
                     {pc[31:3], 3'b000}), $sformatf(
                     "first fetch after the release: valid %b, address %h; resume pc %h",
                     env.vif.fetch_req_valid, env.vif.fetch_req.addr, pc));
  endtask

  virtual task body();
    logic                  [31:0] snap_rf     [32];
    dl_pkg::dl_csr_state_t        snap_csr;
    logic                  [31:0] snap_pc;
    int unsigned                  snap_index;
    int unsigned                  snap_writes;
    int unsigned                  waited;
    longint                       at;
    at = from_reset ? 1 : restore_at;
    for (int unsigned round = 0; round < restore_times; round++) begin
      while ((env.cycle < at) && !finished()) wait_cycles(1);
      if (finished()) break;
      snap_rf     = env.backup.shadow_rf;
      snap_csr    = env.backup.shadow_csr;
      snap_pc     = env.backup.shadow_next_pc;
      snap_index  = env.backup.shadow_index;
      snap_writes = env.backup.shadow_writes;
      if (from_reset) begin
        foreach (snap_rf[i]) snap_rf[i] = '0;
        at = restore_at;
        while ((env.cycle < at) && !finished()) wait_cycles(1);
      end else begin
        wait_cycles(restore_gap);
      end
      if (finished()) break;
      env.hold = 1'b1;
      held_cycles(2, "hold");
      waited = 0;
      while (((env.data.outstanding() != 0) || (env.fetch.pending.size() != 0)) &&
             (waited < 500)) begin
        held_cycles(1, "drain");
        waited++;
      end
      env.report.check(waited < 500, "responses still owed 500 cycles into the hold");
      env.clear = 1'b1;
      held_cycles(1, "clear");
      env.clear = 1'b0;
      // a clear ends WFI sleep: sleep_o falls, so that the cluster's gate follows wake_o again
      env.report.check(env.vif.sleep !== 1'b1, "sleep_o high after a clear");
      env.mem.rollback(snap_writes);
      env.data.resv_valid = 1'b0;
      for (int unsigned i = 0; i < 16; i++) begin
        env.restore          = '0;
        env.restore.rf_we    = (i == 0) ? 2'b10 : 2'b11;
        env.restore.rf_waddr = {5'(2 * i + 1), 5'(2 * i)};
        env.restore.rf_wdata = {snap_rf[2*i+1], snap_rf[2*i]};
        env.restore.csr_we   = i == 0;
        env.restore.csr      = snap_csr;
        env.restore.pc_we    = (i == 0) && !from_reset;
        env.restore.pc       = snap_pc;
        env.restore_valid    = 1'b1;
        held_cycles(1, "restore");
      end
      env.restore_valid = 1'b0;
      env.restore       = '0;
      held_cycles(2, "after restore");
      env.scoreboard.rewind(snap_index);
      env.commits.mem_writes = snap_writes;
      env.backup.shadow_rf = snap_rf;
      env.backup.next_pc_known = 1'b0;
      env.hold = 1'b0;
      check_resume(from_reset ? env.vif.boot_addr : snap_pc);
      rounds_done++;
      $display("[%0t] %s: round %0d: rolled back to Spike record %0d, pc %h", $time, test_name,
               round, snap_index, from_reset ? dl_pkg::BootAddrDefault : snap_pc);
      at = env.cycle + restore_period;
    end
  endtask

  virtual function void report_results();
    env.report.check(rounds_done > 0, "no rollback happened before the program ended");
  endfunction

endclass
