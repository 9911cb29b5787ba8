// top_test_rec_sw_restart: an uncorrectable backup word found in a triple after a restart, where
// a voted copy of the state runs (rapid recovery document, When the hold starts: a restart
// while the log replays whose trigger is one outvoted member leaves the majority standing;
// Uncorrectable word: such a triple takes the software path, RecSwWait, the majority replaying
// on). Every triple runs top_rec_work.S; one triple per +rec_upsets (at most one per triple,
// since the program has no software re-synchronization handler and the triple then waits for
// it): while its main core runs the loop, a helper's output bundle is upset for one cycle in the
// cycle after the main slot was granted an uncancelled access (a first outvote: quiesced, then
// held, cleared, restored and released with the access in the log); in the cycle after the
// release, while the log replays, a helper's bundle is upset again (one outvoted member: a
// restart whose majority stands, FaultRecoveryAgain, the member held alone, the majority
// quiesced and replaying on), and in the cycle after that two bits of a PC or machine-state
// word of the frozen set are inverted: the check finds the word uncorrectable
// (FaultBackupUncorr) and the triple waits for software re-synchronization (RecSwWait,
// SW_RECOVERY) with its majority never held and its outvoted member still held alone. Checks:
// the recovery model and tracker every cycle (hold of every member and of the member alone,
// quiesce, no clear before the software path), the majority's program to its end against
// Spike, the memory image, accesses sent once, the fault log, the recovery page (GROUP_STATE
// RecSwWait with SW_RECOVERY, UNCORR_COUNT, STATUS), as in top_test_recovery.
class top_test_rec_sw_restart extends top_test_recovery;
  bit          armed      [MaxSlots];
  int unsigned second_core[MaxSlots];
  bit          second_done[MaxSlots];
  int unsigned sw_waits;
  bit          stuck;  // a majority that does not run on in the software wait ends the run

  function new(top_cfg cfg);
    super.new(cfg);
    sw_waits = 0;
    stuck    = 1'b0;
    foreach (armed[k]) begin
      armed[k]       = 1'b0;
      second_core[k] = 0;
      second_done[k] = 1'b0;
    end
  endfunction

  // At the release of the first recovery: the second outvote, served at the next edge, while
  // the log replays.
  virtual function void after_release(int unsigned k);
    dl_hmr_pkg::core_out_t mask;
    if (!armed[k]) return;
    armed[k] = 1'b0;
    grpt.check(rtrack[k].log_entries > 0, $sformatf(
               "triple %0d: empty replay log at the release, no restart while replaying", k));
    mark_upset(k, 1'b1, env.ctrl.cycle);
    mask = '0;
    mask.backup.next_pc[$urandom_range(31, 1)] = 1'b1;
    inj.force_done                     = 1'b0;
    inj.force_mask                     = mask;
    inj.force_need_data                = 1'b0;
    inj.force_need_fetch               = 1'b0;
    inj.force_req[second_core[k]]      = 1'b1;
    second_done[k]                     = 1'b1;
    $display("[cycle %0d] triple %0d released with %0d entries: core %0d upset next",
             env.ctrl.cycle, k, rtrack[k].log_entries, second_core[k]);
  endfunction

  task one_triple(int unsigned k);
    int unsigned s;
    int unsigned waited;
    int unsigned rec_before;
    bit          granted;
    longint      cyc;
    int unsigned c;
    s = member(k, 0);
    waited = 0;
    while (!in_loop(
        k
    ) && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    if (!in_loop(k)) return;
    repeat ($urandom_range(200, 20)) @(posedge env.ctrl.clk_core_i);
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
    if (!granted) return;
    rec_before = rtrack[k].recoveries;
    // the outvoted members are helpers: the main core's monitor follows the majority's program
    c = member(k, $urandom_range(2, 1));
    second_core[k] = member(k, $urandom_range(2, 1));
    armed[k] = 1'b1;
    mark_upset(k, 1'b1, env.ctrl.cycle);
    upset_next_pc(c, cyc);
    done_upsets++;
    // the release (sampled 0.3 ns after its edge); the second upset comes at the next edge
    waited = 0;
    while (rtrack[k].recoveries == rec_before && waited < 4000) begin
      @(posedge env.ctrl.clk_core_i);
      #0.35;
      waited++;
    end
    if (!second_done[k]) begin
      grpt.error($sformatf("triple %0d: no release for the second upset", k));
      armed[k] = 1'b0;
      return;
    end
    // the second trigger is in the cycle after the release; the set is frozen from then on
    @(posedge env.ctrl.clk_core_i);
    #0.25;
    upset_backup(k, 2);
    done_upsets++;
    waited = 0;
    while (!rtrack[k].sw_wait && !rtrack[k].held_forever && waited < 400) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(rtrack[k].sw_wait, $sformatf(
               "triple %0d: an uncorrectable word after a replay-phase restart, no software wait",
               k));
    if (rtrack[k].held_forever) begin
      hold_group(k);
      return;
    end
    sw_waits++;
    group_held[k] = 1'b1;
    end_upset(k, 1'b1);
    grpt.check(held_alone(second_core[k]), $sformatf(
               "core %0d of triple %0d not held alone in the software wait (model)",
               second_core[k], k));
    // the outvoted member stays held alone until a software reload the program does not run
    ends[second_core[k]]              = 1'b0;
    free_from[second_core[k]]         = env.ctrl.cycle;
    env.mon[second_core[k]].tentative = 1'b0;
    env.mon[second_core[k]].first_bad = -1;
    env.mon[second_core[k]].done      = 1'b1;
    // the majority runs on with its voted outputs: its main core commits
    begin
      longint retired0;
      retired0 = env.mon[s].retired;
      repeat (500) @(posedge env.ctrl.clk_core_i);
      if (env.mon[s].retired == retired0 && !env.mon[s].done) begin
        grpt.error($sformatf("triple %0d: the majority commits nothing in the software wait", k));
        stuck = 1'b1;
      end
    end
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
    for (int unsigned i = 0; i < upsets && i < num_groups() && !stuck; i++) one_triple(i);
    if (stuck) begin
      finish();
      return;
    end
    wait_ends();
    end_run();
    $display("software path after a restart: %0d triples waiting", sw_waits);
    grpt.check(sw_waits > 0, "no triple reached the software wait");
    check_recovery_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
