// top_test_rec_replay: a replay fault (rapid recovery document, Replay: a re-executed access that
// differs from its log entry is a replay fault, FaultReplay, which starts the sequence again).
// Every pair (+rec_kind=pair) or triple (+rec_kind=triple) runs top_rec_work.S. +rec_upsets
// times, while a group's main core runs the loop, a helper's output bundle is upset for one
// cycle (one next-PC bit) in the cycle after the main slot was granted an uncancelled access,
// so that the access's instruction has not committed at the rollback point and the replay log
// holds it at the release. At the release the same bit of the data address in the EX/MEM
// register of every member is inverted in the first cycle an access is there (the first
// re-executed access: the members still agree, so nothing but the log's compare sees it). The
// tracker compares every uncancelled replay grant with the entry it inferred (the requests the
// slot forwarded), and the recovery model takes the difference as a trigger while replaying:
// FaultReplay logged, the group held from the cycle after, drained, checked, cleared, restored
// from the set as the reports checked since the release left it, released, and the log replayed
// from its head again, now without a difference. Checks: those of top_test_recovery (model and
// tracker every cycle, Spike from each rollback record, the memory image, accesses sent once,
// the fault log with its FaultReplay entries, the recovery page), and at least one replay fault
// seen by the tracker's compare for every two upsets.
class top_test_rec_replay extends top_test_recovery;
  int unsigned replay_tries;
  int unsigned replay_faults_seen;
  bit          want_replay   [MaxSlots];
  longint      replay_upset_at[MaxSlots];

  function new(top_cfg cfg);
    super.new(cfg);
    replay_tries       = 0;
    replay_faults_seen = 0;
    foreach (want_replay[k]) begin
      want_replay[k]     = 1'b0;
      replay_upset_at[k] = -1;
    end
  endfunction

  // At the release of a recovery whose log holds entries: the first re-executed access of every
  // member gets one address bit inverted (top_inject_if pipe_*, field 1, applied by tb_top in
  // the first cycle an access is in the EX/MEM register, the same cycle in every member).
  virtual function void after_release(int unsigned k);
    if (!want_replay[k]) return;
    want_replay[k] = 1'b0;
    if (rtrack[k].log_entries == 0) begin
      $display("group %0d: empty replay log at the release, no replay upset", k);
      return;
    end
    replay_tries++;
    mark_upset(k, triples, env.ctrl.cycle);
    inj.pipe_done  = 1'b0;
    inj.pipe_field = 1;
    inj.pipe_bit   = $urandom_range(9, 2);
    for (int unsigned m = 0; m < (triples ? 3 : 2); m++) inj.pipe_req[member(k, m)] = 1'b1;
    replay_upset_at[k] = env.ctrl.cycle;
    $display("[cycle %0d] group %0d: replay upset requested, address bit %0d, %0d entries",
             env.ctrl.cycle, k, inj.pipe_bit, rtrack[k].log_entries);
  endfunction

  // One upset of group k in the cycle after its main slot was granted an uncancelled access.
  task upset_after_grant(int unsigned k);
    int unsigned s;
    int unsigned waited;
    int unsigned rec_before;
    int unsigned faults_before;
    longint      cyc;
    bit          granted;
    s = member(k, 0);
    waited = 0;
    while (!in_loop(
        k
    ) && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    if (!in_loop(k) || rtrack[k].active || group_held[k]) return;
    repeat ($urandom_range(200, 20)) @(posedge env.ctrl.clk_core_i);
    // the grant is seen after the edge; the force request made then is served at the next edge
    granted = 1'b0;
    waited  = 0;
    while (!granted && waited < 2000) begin
      @(posedge env.ctrl.clk_core_i);
      #0.4;
      waited++;
      granted = !rtrack[k].active && !rtrack[k].replaying &&
                inj.slot_out[s].data_req_valid === 1'b1 && inj.slot_in[s].data_gnt === 1'b1 &&
                inj.slot_out[s].data_cancel !== 1'b1;
    end
    if (!granted || !in_loop(k)) return;
    rec_before    = rtrack[k].recoveries;
    faults_before = rtrack[k].replay_faults;
    want_replay[k] = 1'b1;
    mark_upset(k, triples, env.ctrl.cycle);
    upset_next_pc(member(k, $urandom_range(triples ? 2 : 1, 1)), cyc);
    done_upsets++;
    // the recovery, the replay upset at its release, the restart and its release
    waited = 0;
    while ((rtrack[k].recoveries < rec_before + 2 || rtrack[k].active) && waited < 6000 &&
           !rtrack[k].held_forever) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
      // no replay fault followed the replay upset (the first access there was cancelled)
      if (rtrack[k].recoveries == rec_before + 1 && !rtrack[k].active &&
          replay_upset_at[k] >= 0 && env.ctrl.cycle > replay_upset_at[k] + 300 &&
          rtrack[k].replay_faults == faults_before) begin
        break;
      end
    end
    want_replay[k] = 1'b0;
    for (int unsigned m = 0; m < (triples ? 3 : 2); m++) inj.pipe_req[member(k, m)] = 1'b0;
    if (rtrack[k].replay_faults > faults_before) begin
      replay_faults_seen += rtrack[k].replay_faults - faults_before;
    end else if (replay_upset_at[k] >= 0) begin
      $display("group %0d: the replay upset at %0d led to no replay fault", k, replay_upset_at[k]);
      // an upset that reached no compared access changed nothing the monitors compare
      if (!rtrack[k].active) end_upset(k, triples);
    end
    replay_upset_at[k] = -1;
    grpt.check(rtrack[k].recoveries > rec_before, $sformatf(
               "group %0d: no recovery after the upset at %0d", k, cyc));
  endtask

  virtual task body();
    fork
      model_run();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    for (int unsigned c = 0; c < n; c++) begin
      loop_lo[c] = env.prog_symbol(c, "tb_rec_loop");
      loop_hi[c] = env.prog_symbol(c, "tb_rec_loop_end");
    end
    set_modes();
    env.boot();
    for (int unsigned i = 0; i < upsets; i++) upset_after_grant(i % num_groups());
    wait_ends();
    end_run();
    $display("replay: %0d upsets, %0d replay upsets, %0d replay faults", done_upsets,
             replay_tries, replay_faults_seen);
    grpt.check(replay_faults_seen > 0 && 2 * replay_faults_seen >= done_upsets, $sformatf(
               "%0d replay faults for %0d upsets", replay_faults_seen, done_upsets));
    check_recovery_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
