// top_test_rec_software: the software re-synchronization of a triple run to its end (rapid
// recovery document, Sequence controller, uncorrectable word; redundancy unit document,
// Software re-synchronization of a triple; software document, Software re-synchronization).
// Every triple in triple mode runs top_rec_sw.S, linked after sw/boot.S, sw/split_lock.S and
// sw/resync.S. +rec_upsets=N times, one at a time in a random triple while its main core runs
// the program's loop: a one-cycle output upset of a helper (member 1 or 2) outvotes it and
// starts a sequence whose majority stands; two cycles into its drain two bits of a PC or
// machine-state word of the frozen backup set are inverted, so that the check finds an
// uncorrectable word. The majority then runs on with the outvoted member held alone; the
// recovery unit's interrupt enters boot.S's trap entry and dl_resync_save, which unloads the
// state to the stack and writes SP[k]; once the group sleeps every member is cleared, boots
// into boot.S's reload and dl_resync_restore, which reloads the state and writes 0 to SP[k];
// the group's mret resumes the interrupted thread on all three members. +rsw_defer: the upset
// is made in a cycle where the helper presents an access outside the scratchpad, so that an
// access granted in the trigger cycle is deferred and re-issued on the software path (counted;
// the run fails without at least one).
// Checked, besides top_test_recovery's checks (the recovery controller model every cycle: the
// hold of the member alone, the quiesce, no clear before the software wait, the reload's one
// clear of every member in the model's cycle, no restore; fault events, fault outputs, the
// recovery page's registers at the end): the members' commits and gated clocks equal each
// other from the reload's clear on (the outvoted member runs in lockstep again); every commit
// outside the start code and the software routines matches Spike's fault-free run of the same
// image, whose commits also give the memory image compared at the end (the scratchpad region,
// the fabric words, the shared AMO word); every memory instruction of Spike's run and of the
// routines left the main slot once; GROUP_STATE during the wait (RecSwWait, or RecSwReload
// without SW_RECOVERY once the group slept; RecSwWait with SW_RECOVERY in one read at least) and
// SP[k] 0 with OUTVOTED clear after the reload.
class top_test_rec_software extends top_test_recovery;
  localparam logic [11:0] HmrSp0 = 12'h080;

  bit          defer_mode;
  int unsigned sw_done;
  int unsigned wait_reads;
  int unsigned wait_irq_seen;
  logic [1:0]  resp_w;

  function new(top_cfg cfg);
    super.new(cfg);
    defer_mode = $test$plusargs("rsw_defer");
    sw_done    = 0;
    wait_reads = 0;
    wait_irq_seen = 0;
  endfunction

  // The main slot of triple k presents an access outside the scratchpad in this cycle.
  function bit fabric_request(int unsigned k);
    dl_hmr_pkg::core_out_t o;
    o = inj.core_out[member(k, 1)];
    return o.data_req_valid === 1'b1 && !top_recovery_track::in_spm(o.data_req.addr);
  endfunction

  // One software re-synchronization of triple k: the upsets, the wait, the reload, the
  // outvoted member back in the group.
  task sw_upset(int unsigned k, output bit applied);
    int unsigned           m;
    int unsigned           c;
    int unsigned           mc;
    int unsigned           waited;
    longint                cyc;
    dl_hmr_pkg::core_out_t mask;
    logic           [31:0] value;
    bit                    rehold;
    int unsigned           rec0;
    applied = 1'b0;
    m       = $urandom_range(2, 1);
    c       = member(k, m);
    mc      = member(k, 0);
    waited  = 0;
    while (!in_loop(
        k
    ) && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    if (!in_loop(k)) return;
    repeat ($urandom_range(200, 20)) @(posedge env.ctrl.clk_core_i);
    if (defer_mode) begin
      // the force takes effect in the cycle after the request: wait for a cycle just before
      // one in which the request stays presented
      waited = 0;
      while (!fabric_request(k) && waited < 2000) begin
        @(posedge env.ctrl.clk_core_i);
        #0.3;
        waited++;
      end
    end
    if (!in_loop(k) || rtrack[k].active || rtrack[k].sw_wait) return;
    mark_upset(k, 1'b1, env.ctrl.cycle);
    mask = '0;
    mask.backup.next_pc[$urandom_range(31, 1)] = 1'b1;
    upset_bundle(c, mask, defer_mode, cyc);
    upset_backup(k, 2);
    applied = 1'b1;
    done_upsets++;
    waited = 0;
    while (!rtrack[k].sw_wait && waited < 3000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(rtrack[k].sw_wait, $sformatf(
               "triple %0d with an uncorrectable backup word: no software wait", k));
    if (!rtrack[k].sw_wait) begin
      hold_group(k);
      return;
    end
    // the majority's commits were right all along; the outvoted member is held alone and is
    // compared again once the reload has cleared it
    end_upset(k, 1'b1);
    grpt.check(held_alone(c), $sformatf(
               "core %0d of triple %0d not held alone in the software wait (model)", c, k));
    free_from[c]         = env.ctrl.cycle;
    env.mon[c].tentative = 1'b0;
    env.mon[c].first_bad = -1;
    env.mon[c].done      = 1'b1;
    ends[c]              = 1'b0;
    // GROUP_STATE in the wait: RecSwWait (4) with SW_RECOVERY, or the reload (5) once the
    // group has saved and slept (the read takes a few tens of cycles)
    env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h010 + 12'(4 * k)), value, resp_w);
    wait_reads++;
    grpt.check(resp_w === 2'b00 && (value[2:0] === 3'd4 ||
                                    (value[2:0] === 3'd5 && value[16] === 1'b0)), $sformatf(
               "GROUP_STATE[%0d] %h in the software wait", k, value));
    if (value[2:0] === 3'd4 && value[16] === 1'b1) wait_irq_seen++;
    // the reload's clear: from it on the three members run as one
    waited = 0;
    while (rtrack[k].sw_clear_cycle < 0 && rtrack[k].sw_wait && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(rtrack[k].sw_clear_cycle >= 0, $sformatf(
               "triple %0d: no clear for the software reload within 20000 cycles", k));
    if (rtrack[k].sw_clear_cycle < 0) begin
      hold_group(k);
      return;
    end
    @(posedge env.ctrl.clk_core_i);
    #0.4;
    @(posedge env.ctrl.clk_core_i);
    #0.4;
    // the clear ends the member's hold, and the reload rewrites every register and CSR: the
    // member is not held alone again (rapid recovery document, RecSwWait, Outvoted member)
    rehold = held_alone(c) || inj.core_hold[c] === 1'b1;
    grpt.check(!rehold, $sformatf(
               "core %0d of triple %0d held alone again after the software reload's clear", c, k));
    if (!rehold) free_from[c] = -1;
    // the reload's end: SP[k] written 0, OUTVOTED cleared with the release
    waited = 0;
    while (rtrack[k].sw_wait && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(!rtrack[k].sw_wait, $sformatf(
               "triple %0d: the software reload did not end within 20000 cycles", k));
    if (rtrack[k].sw_wait) return;
    outvoted[k] = 3'b000;
    sw_done++;
    hmr_expect($sformatf("SP[%0d] after the software reload", k), HmrSp0 + 12'(4 * k), 32'h0);
    if (rehold) begin
      // the member still differs: the idle controller outvotes it again and re-synchronizes
      // the triple by rollback, whose release takes the member's monitor to the rollback
      // record (on_release); the run goes on from there
      waited = 0;
      rec0   = rtrack[k].recoveries;
      while (rtrack[k].recoveries == rec0 && waited < 3000) begin
        @(posedge env.ctrl.clk_core_i);
        waited++;
      end
      grpt.check(rtrack[k].recoveries > rec0, $sformatf(
                 "triple %0d: no recovery of the member held after the software reload", k));
      $display("[cycle %0d] triple %0d: core %0d re-synchronized by rollback after the reload",
               env.ctrl.cycle, k, c);
      return;
    end
    // the reload's last instructions and the trap entry's epilogue are outside Spike's trace:
    // the outvoted member's comparison resumes at the main core's next record
    env.mon[c].sb.rewind(env.mon[mc].sb.index);
    while (env.mon[c].idx_cycle.size() < env.mon[c].sb.index) begin
      env.mon[c].idx_cycle.push_back(env.ctrl.cycle);
    end
    env.mon[c].done = 1'b0;
    ends[c]         = 1'b1;
    hmr_expect($sformatf("TRIPLE_MODE[%0d] after the software reload", k),
               HmrTripleMode0 + 12'(4 * k), 32'h0000_0003, 32'h0107_0003);
    $display("[cycle %0d] triple %0d runs resynchronized (core %0d back in lockstep)",
             env.ctrl.cycle, k, c);
  endtask

  virtual task body();
    int unsigned reloads;
    int unsigned deferred;
    fork
      model_run();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    for (int unsigned c = 0; c < n; c++) begin
      int unsigned p;
      p          = main_of[c];
      loop_lo[c] = env.prog_symbol(p, "tb_rec_loop");
      loop_hi[c] = env.prog_symbol(p, "tb_rec_loop_end");
      // the start code, the trap entry and the software routines lie below main
      env.mon[c].sb.skip_lo = cfg.fab_base(p);
      env.mon[c].sb.skip_hi = env.prog_symbol(p, "tb_rsw_main");
    end
    set_modes();
    env.boot();
    for (int unsigned i = 0; i < upsets; i++) begin
      bit          applied;
      int unsigned k;
      k = $urandom_range(num_groups() - 1, 0);
      sw_upset(k, applied);
      if (!applied) $display("upset %0d: triple %0d had left its loop", i, k);
    end
    wait_ends();
    end_run();
    reloads  = 0;
    deferred = 0;
    for (int unsigned k = 0; k < num_groups(); k++) begin
      reloads += rtrack[k].sw_reloads;
      deferred += rtrack[k].deferred_count;
      grpt.check(!rtrack[k].sw_wait && !rtrack[k].active, $sformatf(
                 "triple %0d still in a recovery at the end", k));
    end
    $display("%s", $sformatf(
             {"software re-synchronization: %0d upsets applied, %0d reloads, %0d accesses ",
              "deferred and re-issued, %0d GROUP_STATE reads in the wait"}, done_upsets,
             reloads, deferred, wait_reads));
    grpt.check(done_upsets >= (upsets + 1) / 2, $sformatf(
               "only %0d of %0d upsets applied", done_upsets, upsets));
    grpt.check(reloads == done_upsets && sw_done == done_upsets, $sformatf(
               "%0d software reloads (%0d followed) for %0d upsets", reloads, sw_done,
               done_upsets));
    // the recovery page shows the request: RecSwWait with SW_RECOVERY in at least one read
    grpt.check(wait_irq_seen > 0, "GROUP_STATE never read RecSwWait with SW_RECOVERY");
    if (defer_mode) begin
      grpt.check(deferred > 0, "no access deferred in a trigger cycle of the software path");
    end
    check_recovery_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
