// dl_core_test_rollback: rollback through hold, clear and restore with an uncached (fabric
// region) data access outstanding when hold_i rises, compared with Spike across the rollback.
// From cycle +restore_at on, each round waits for a granted, not cancelled data access to the
// fabric region and takes, in its grant cycle, the state a recovery unit holds (the register
// file shadowed from backup_o, the CSR state and next_pc, the Spike record and the count of
// committed memory writes): the access's instruction has not committed, so it lies after the
// rollback point. hold_i rises round % 4 cycles later, while the response is still owed (the
// fabric latency is longer); the response arrives during the hold and may be dropped
// (doc/interfaces.rst, hold_i). Then: drain, clear, memory rolled back to the committed writes,
// x1..x31 restored two a cycle with the CSR state and the PC, the Spike comparison rewound,
// release. The program must re-execute the access and match Spike to the end.
// Also checked: nothing leaves or commits while held.
class dl_core_test_rollback extends dl_core_ext_test_base;

  int unsigned        restore_at;
  int unsigned        restore_times;
  int unsigned        rounds_done;
  bit                 grant_seen;
  longint             grant_cycle;
  logic        [31:0] grant_addr;
  bit                 grant_store;

  function new(virtual dl_core_tb_if vif, dl_pkg::dl_cfg_t core_cfg);
    super.new(vif, core_cfg, "rollback_uncached");
    restore_at    = 500;
    restore_times = 4;
    rounds_done   = 0;
    grant_seen    = 1'b0;
    void'($value$plusargs("restore_at=%d", restore_at));
    void'($value$plusargs("restore_times=%d", restore_times));
  endfunction

  function bit finished();
    return env.tohost.done || (env.cycle >= env.cfg.max_cycles);
  endfunction

  // A granted, not cancelled access to the fabric region in this cycle.
  virtual function void per_cycle();
    if ((env.vif.data_req_valid === 1'b1) && (env.vif.data_gnt === 1'b1) &&
        (env.vif.data_cancel !== 1'b1) && (env.vif.data_req.addr[31] == 1'b1) &&
        (env.vif.hold !== 1'b1)) begin
      grant_seen  = 1'b1;
      grant_cycle = env.cycle;
      grant_addr  = env.vif.data_req.addr;
      grant_store = env.vif.data_req.we;
    end
  endfunction

  task automatic held_cycles(int unsigned n, string phase);
    for (int unsigned i = 0; i < n; i++) begin
      wait_cycles(1);
      env.report.check(env.vif.fetch_req_valid !== 1'b1, $sformatf(
                       "fetch request in held cycle %0d (%s)", i, phase));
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
    bit                           owed;
    longint                       at;
    at = restore_at;
    for (int unsigned round = 0; round < restore_times; round++) begin
      while ((env.cycle < at) && !finished()) wait_cycles(1);
      grant_seen = 1'b0;
      waited     = 0;
      while (!grant_seen && !finished() && (waited < 5000)) begin
        wait_cycles(1);
        waited++;
      end
      if (finished()) break;
      env.report.check(grant_seen, "no uncached access within 5000 cycles");
      if (!grant_seen) break;
      // the grant cycle's state, sampled with it
      snap_rf     = env.backup.shadow_rf;
      snap_csr    = env.backup.shadow_csr;
      snap_pc     = env.backup.shadow_next_pc;
      snap_index  = env.backup.shadow_index;
      snap_writes = env.backup.shadow_writes;
      for (int unsigned k = 0; k < round % 4; k++) wait_cycles(1);
      owed = env.data.outstanding() != 0;
      env.report.check(owed, $sformatf(
                       "round %0d: the response of the %s at %h came before the hold (%0d cycles)",
                       round,
                       grant_store ? "store" : "load",
                       grant_addr,
                       round % 4
                       ));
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
        env.restore.pc_we    = i == 0;
        env.restore.pc       = snap_pc;
        env.restore_valid    = 1'b1;
        held_cycles(1, "restore");
      end
      env.restore_valid = 1'b0;
      env.restore       = '0;
      held_cycles(2, "after restore");
      env.scoreboard.rewind(snap_index);
      env.commits.mem_writes   = snap_writes;
      env.backup.shadow_rf     = snap_rf;
      env.backup.next_pc_known = 1'b0;
      env.hold                 = 1'b0;
      check_resume(snap_pc);
      rounds_done++;
      $display("[%0t] rollback_uncached: round %0d: %s at %h outstanding, hold %0d cycles %s %h",
               $time, round, grant_store ? "store" : "load", grant_addr, round % 4,
               "after its grant; resumed at", snap_pc);
      at = env.cycle + 200;
    end
  endtask

  virtual function void report_results();
    env.report.check(
      rounds_done == restore_times, $sformatf(
      "%0d of %0d rollbacks done before the program ended", rounds_done, restore_times));
  endfunction

endclass
