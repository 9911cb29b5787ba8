// top_test_recovery: upsets injected by force into grouped cores, each recovered by rollback.
// Every pair in dual mode (+rec_kind=pair) or every triple in triple mode (+rec_kind=triple)
// runs the program set's program (top_rec_work.S or top_rec_lrsc.S). +rec_upsets=N upsets, one
// at a time, each in a random group and member while the group's main core runs the program's
// loop (tb_rec_loop .. tb_rec_loop_end), a random 20 .. 200 cycles apart. +rec_mode selects:
// * random (default): each upset of a kind drawn from +rec_targets (comma list): out (the
//   member's whole output bundle for one cycle, one bit of the backup report's next PC,
//   register-write data or the data request), rf (one bit of register a2, the loop's state),
//   pipe (one bit of the EX/MEM register: a register-writing result, a data address or store
//   data), bk1 / bk2 (an output upset that starts a recovery, then in its drain, with the set
//   frozen, one or two bits of a PC or machine-state word of the group's backup set: corrected
//   in place and counted, or uncorrectable: a pair stays held, a triple's majority runs on
//   without a rollback and waits for software re-synchronization while the outvoted member,
//   a helper for bk2, stays held alone);
// * latency: output upsets of a helper in cycles where the main slot has no access
//   outstanding; prints the figure of each recovery (mismatch to the first fetch request of the
//   main slot after the release) and fails if one with nothing outstanding exceeds 30 cycles
//   (the requirements' rapid-recovery target);
// * second: a second output upset of another member in a random restore beat 3 .. 15 of the
//   recovery of the first (a second mismatch: the sequence restarts from the same frozen set,
//   FaultRecoveryAgain), +rec_again=N such upsets per recovery (N = 4 passes the restart limit:
//   the group stays held); a register-file upset of a member during the restarted drain, which
//   the restore overwrites;
// * lrsc: output upsets right after the group commits the LR of top_rec_lrsc.S's LR/SC pair, so
//   that the reservation spans the recovery: the SC after the release must fail unless it, or a
//   freshly executed LR before it, is not answered from the replay log (the recovery clears the
//   group's reservation; a replayed LR sets none); its retry lies outside Spike's trace.
// Every upset but a lone backup upset is followed by a recovery within 3,000 cycles; the
// recovery controller model and the tracker check every cycle of it (top_recovery_track); the
// members' commits are compared tentatively from the upset to the rollback and then again
// against Spike from the rollback record. At the end: every program to its exit, Spike's
// commits, the memory image as Spike's fault-free run leaves it (scratchpad regions, fabric
// bytes, the shared AMO word), the number of accesses each group sent equal to Spike's memory
// instructions (none performed twice), the fault log against the boundary model's and the
// recovery model's events, the fault outputs, and the recovery page's registers against the
// recovery model.
class top_test_recovery extends top_group_base;
  localparam int unsigned LatencyTarget = 30;
  localparam logic [31:0] RecIdValue = 32'h444C_5252;

  bit triples;
  logic [7:0] groups;  // +rec_groups: groups formed (default all), the rest run alone
  string mode;
  int unsigned upsets;
  int unsigned again;
  string targets[$];
  logic [31:0] loop_lo[MaxCores];
  logic [31:0] loop_hi[MaxCores];
  logic [31:0] lr_pc[MaxCores];
  int unsigned done_upsets;
  int unsigned masked_upsets;
  int unsigned sc_fail_expected;
  bit group_held[MaxSlots];

  function new(top_cfg cfg);
    string kind;
    string list;
    super.new(cfg);
    kind   = "pair";
    list   = "out,rf,pipe";
    mode   = "random";
    upsets = 6;
    again  = 1;
    void'($value$plusargs("rec_kind=%s", kind));
    void'($value$plusargs("rec_targets=%s", list));
    void'($value$plusargs("rec_upsets=%d", upsets));
    void'($value$plusargs("rec_mode=%s", mode));
    void'($value$plusargs("rec_again=%d", again));
    groups = '1;
    void'($value$plusargs("rec_groups=%h", groups));
    triples = kind == "triple";
    split_list(list, targets);
    if (triples) begin
      for (int unsigned k = 0; k < num_triples; k++) triple_on[k] = groups[k];
    end else begin
      for (int unsigned k = 0; k < num_pairs; k++) pair_on[k] = groups[k];
    end
    update_groups();
    follow_mains();
    done_upsets      = 0;
    masked_upsets    = 0;
    sc_fail_expected = 0;
    foreach (group_held[k]) group_held[k] = 1'b0;
  endfunction

  static function void split_list(string list, ref string items[$]);
    int unsigned start;
    start = 0;
    for (int unsigned i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (i > start) items.push_back(list.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  function int unsigned num_groups();
    return triples ? num_triples : num_pairs;
  endfunction

  function int unsigned member(int unsigned k, int unsigned m);
    return triples ? triple_member(k, m) : pair_member(k, m);
  endfunction

  // The main core of group k runs the loop, far enough from its end for a recovery.
  function bit in_loop(int unsigned k);
    top_core_monitor mon;
    mon = env.mon[member(k, 0)];
    if (mon.done || mon.sb.index + 40 >= mon.sb.expected.size()) return 1'b0;
    return mon.sb.expected[mon.sb.index].pc >= loop_lo[member(
      k, 0
    )] && mon.sb.expected[mon.sb.index].pc < loop_hi[member(
      k, 0
    )] && (mon.sb.index + 200 < mon.sb.expected.size());
  endfunction

  // The group's last commit is the LR of the program's LR/SC pair.
  function bit after_lr(int unsigned k);
    top_core_monitor mon;
    mon = env.mon[member(k, 0)];
    return mon.sb.index > 0 && mon.sb.index < mon.sb.expected.size() &&
           mon.sb.expected[mon.sb.index-1].pc == lr_pc[member(
      k, 0
    )];
  endfunction

  // The main slot of group k has nothing outstanding and presents no data request.
  function bit slot_quiet(int unsigned k);
    int unsigned s;
    s = member(k, 0);
    return acc_pending[s] == 0 && rtrack[k].outstanding == 0 &&
           inj.core_out[s].data_req_valid !== 1'b1 && inj.slot_out[s].data_req_valid !== 1'b1;
  endfunction

  // One upset of the given kind in member m of group k; applied = 0 when the group left the
  // loop before it could be applied.
  task one_upset(int unsigned k, int unsigned m, string kind, output bit applied);
    int unsigned           c;
    longint                cyc;
    dl_hmr_pkg::core_out_t mask;
    int unsigned           rec_before;
    longint                mism_before;
    int unsigned           waited;
    bit                    expect_rec;
    c       = member(k, m);
    applied = 1'b0;
    // the latency figure's upsets and the first mismatch of a second-fault run: output upsets,
    // which change no state, start no access and mismatch at once
    if (mode == "latency" || mode == "second") kind = "out";
    // an uncorrectable word in a triple leaves its outvoted member held alone until a software
    // reload that the program does not run: that member is a helper, so that the main core's
    // monitor follows the majority's program to its end
    if (kind == "bk2" && triples && m == 0) begin
      m = $urandom_range(2, 1);
      c = member(k, m);
    end
    waited     = 0;
    expect_rec = 1'b1;
    if (group_held[k]) return;
    while (!in_loop(
      k
    ) && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    if (!in_loop(k)) return;
    repeat ($urandom_range(200, 20)) @(posedge env.ctrl.clk_core_i);
    if (mode == "lrsc") begin
      waited = 0;
      while (!after_lr(
        k
      ) && waited < 5000) begin
        @(posedge env.ctrl.clk_core_i);
        waited++;
      end
      if (!after_lr(k)) return;
      repeat ($urandom_range(12, 0)) @(posedge env.ctrl.clk_core_i);
    end
    if (mode == "latency") begin
      waited = 0;
      while (!slot_quiet(
        k
      ) && waited < 1000) begin
        @(posedge env.ctrl.clk_core_i);
        waited++;
      end
    end
    if (!in_loop(k) || rtrack[k].active) return;
    rec_before  = rtrack[k].recoveries;
    mism_before = mismatch_cycles;
    mark_upset(k, triples, env.ctrl.cycle);
    case (kind)
      "rf":   upset_regfile(c, 12, $urandom_range(31, 0), cyc);
      "pipe": upset_pipe(c, $urandom_range(2, 0), $urandom_range(31, 2), cyc);
      "bk1", "bk2": begin
        upset_next_pc(c, cyc);
        upset_backup(k, (kind == "bk2") ? 2 : 1);
        // an uncorrectable word: a pair stays held, a triple runs on without a rollback and
        // waits for software (the program has no handler for it)
        if (kind == "bk2") expect_rec = 1'b0;
      end
      default: begin
        if (mode == "latency" || mode == "lrsc") begin
          upset_next_pc(c, cyc);
        end else begin
          mask = '0;
          case ($urandom_range(
            2, 0
          ))
            0: mask.backup.next_pc[$urandom_range(31, 1)] = 1'b1;
            1: mask.backup.rf_wdata[0][$urandom_range(31, 0)] = 1'b1;
            default: mask.data_req.addr[$urandom_range(9, 2)] = 1'b1;
          endcase
          upset_bundle(c, mask, 1'b0, cyc);
        end
      end
    endcase
    applied = 1'b1;
    done_upsets++;
    if (mode == "second") second_upsets(k, m);
    if (!expect_rec) begin
      repeat (200) @(posedge env.ctrl.clk_core_i);
      if (!triples) begin
        grpt.check(rtrack[k].held_forever, $sformatf(
                   "pair %0d with an uncorrectable backup word is not held", k));
        hold_group(k);
      end else begin
        grpt.check(rtrack[k].sw_wait, $sformatf(
                   "triple %0d with an uncorrectable backup word: no software wait", k));
        // it waits for software, which the program does not run: no more upsets there
        group_held[k] = 1'b1;
        end_upset(k, triples);
        // the outvoted member stays held alone (rapid recovery document, Outvoted member): it
        // commits nothing more, its program does not end, its trace and clock are not
        // compared with the main core's
        grpt.check(held_alone(c), $sformatf(
                   "core %0d of triple %0d not held alone in the software wait (model)", c, k));
        ends[c]              = 1'b0;
        free_from[c]         = env.ctrl.cycle;
        env.mon[c].tentative = 1'b0;
        env.mon[c].first_bad = -1;
        env.mon[c].done      = 1'b1;
      end
      return;
    end
    // the recovery that undoes it
    waited = 0;
    while (rtrack[k].recoveries == rec_before && !rtrack[k].held_forever && waited < 3000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    if (rtrack[k].held_forever) begin
      hold_group(k);
    end else if (rtrack[k].recoveries == rec_before) begin
      if (env.mon[member(k, 0)].done || mismatch_cycles == mism_before) begin
        // the program ended first, or the upset register was overwritten before any use: no
        // bundle ever differed (the tentative comparison then finds no differing commit)
        masked_upsets++;
        $display("group %0d: the %s upset at %0d never reached an output", k, kind, cyc);
        end_upset(k, triples);
      end else begin
        grpt.error($sformatf(
                   "group %0d: no recovery within 3000 cycles of the %s upset at %0d", k, kind, cyc
                   ));
        end_upset(k, triples);
      end
    end
  endtask

  // The group stays held (uncorrectable word of a pair, restart limit): its program does not
  // end, its commits so far stand.
  function void hold_group(int unsigned k);
    group_held[k] = 1'b1;
    // the commits since the rollback point are discarded with the held state: no comparison
    for (int unsigned m = 0; m < (triples ? 3 : 2); m++) begin
      int unsigned c;
      c                    = member(k, m);
      ends[c]              = 1'b0;
      free_from[c]         = -1;
      env.mon[c].tentative = 1'b0;
      env.mon[c].first_bad = -1;
      env.mon[c].done      = 1'b1;
    end
    $display("group %0d stays held", k);
  endfunction

  // Second mismatches during the recovery of group k: `again` one-cycle output upsets of
  // another member, each in a random restore beat 3 .. 15 of the running sequence, and a
  // register-file upset of a member during the drain that follows the first.
  task second_upsets(int unsigned k, int unsigned m);
    for (int unsigned i = 0; i < again; i++) begin
      int unsigned target;
      int unsigned waited;
      int unsigned restarts0;
      longint      cyc;
      target    = $urandom_range(15, 3);
      restarts0 = rtrack[k].restarts;
      waited    = 0;
      // the force request takes effect in the cycle after it is made
      while (rtrack[k].cur_beat != int'(target) - 1 && waited < 400) begin
        @(posedge env.ctrl.clk_core_i);
        waited++;
      end
      if (rtrack[k].cur_beat != int'(target) - 1) begin
        grpt.error($sformatf("group %0d: restore beat %0d never reached", k, target));
        return;
      end
      upset_next_pc(member(k, (m + 1) % (triples ? 3 : 2)), cyc);
      $display("[cycle %0d] second upset of group %0d in restore beat %0d", cyc, k, target);
      repeat (2) @(posedge env.ctrl.clk_core_i);
      grpt.check(rtrack[k].restarts == restarts0 + 1 || rtrack[k].held_forever, $sformatf(
                 "group %0d: the upset in restore beat %0d did not restart it", k, target));
      if (i == 0 && !rtrack[k].held_forever) begin
        longint rcyc;
        upset_regfile(member(k, m), $urandom_range(31, 1), $urandom_range(31, 0), rcyc);
      end
    end
  endtask

  // Inverts one bit of a field of core's EX/MEM register (top_inject_if pipe_*).
  task upset_pipe(int unsigned core, int unsigned field, int unsigned bit_idx, output longint cyc);
    int unsigned waited;
    inj.pipe_done      = 1'b0;
    inj.pipe_field     = field;
    inj.pipe_bit       = bit_idx;
    inj.pipe_req[core] = 1'b1;
    waited             = 0;
    while (!inj.pipe_done && waited < 2000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(inj.pipe_done, $sformatf("pipeline upset of core %0d never applied", core));
    inj.pipe_req[core] = 1'b0;
    cyc = inj.pipe_cycle;
    $display("[cycle %0d] pipeline upset of core %0d: field %0d bit %0d", cyc, core, field,
             bit_idx);
  endtask

  // LR/SC across the recovery of group k (released now): Spike's records from the rollback
  // point on, the first log_entries memory instructions of which the replay log answers. The
  // SC must fail unless the SC is replayed or the LR before it is executed afresh.
  virtual function void after_release(int unsigned k);
    dl_core_scoreboard sb;
    int unsigned       r;
    int                sc_i;
    int                lr_i;
    int unsigned       mem_seen;
    bit                sc_replayed;
    bit                lr_fresh;
    if (mode != "lrsc") return;
    sb   = env.mon[member(k, 0)].sb;
    r    = rtrack[k].rollback_idx;
    sc_i = -1;
    lr_i = -1;
    for (int unsigned i = r; i < sb.expected.size(); i++) begin
      if (sb.expected[i].pc == env.mon[member(k, 0)].sc_pc) begin
        sc_i = i;
        break;
      end
    end
    if (sc_i < 0) return;
    for (int i = sc_i - 1; i >= 0; i--) begin
      if (sb.expected[i].pc == lr_pc[member(k, 0)]) begin
        lr_i = i;
        break;
      end
    end
    mem_seen    = 0;
    sc_replayed = 1'b0;
    lr_fresh    = 1'b0;
    for (int unsigned i = r; i <= sc_i; i++) begin
      if (sb.expected[i].trap || !top_core_monitor::is_mem_insn(sb.expected[i].insn)) continue;
      if (i == sc_i) sc_replayed = mem_seen < rtrack[k].log_entries;
      if (int'(i) == lr_i) lr_fresh = mem_seen >= rtrack[k].log_entries;
      mem_seen++;
    end
    if (sc_replayed || (lr_i >= int'(r) && lr_fresh)) return;
    sc_fail_expected++;
    for (int unsigned m = 0; m < (triples ? 3 : 2); m++) begin
      env.mon[member(k, m)].sc_fail_expected = 1'b1;
    end
    $display(
      "group %0d: the SC after this recovery must fail (LR record %0d, SC %0d, rollback %0d)", k,
      lr_i, sc_i, r);
  endfunction

  // The recovery page's registers against the recovery controller model (rapid recovery
  // document, Registers).
  task check_recovery_regs();
    logic [31:0] value;
    logic [ 1:0] resp;
    logic [31:0] want;
    env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h000), value, resp);
    grpt.check(resp === 2'b00 && value === RecIdValue, $sformatf(
               "recovery ID %h (response %0d)", value, resp));
    want = 32'(n / 2) | (32'(4) << 4) | (32'(82) << 8) | (32'(16) << 16) | (32'(6) << 24);
    env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h004), value, resp);
    grpt.check(resp === 2'b00 && value === want, $sformatf(
               "recovery CONFIG %h, expected %h", value, want));
    for (int unsigned g = 0; g < n / 2; g++) begin
      logic [31:0] st;
      st = rmodel.group_state(g, 1'b0);
      st = rmodel.group_state(g, st[2:0] == 3'd4);
      env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h010 + 12'(4 * g)), value, resp);
      grpt.check(resp === 2'b00 && (value & 32'h0001_3017) === st, $sformatf(
                 "GROUP_STATE[%0d] %h, the model's %h (fields 16, 13:12, 4, 2:0)", g, value, st));
      want = rmodel.group_cause(g);
      env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h020 + 12'(4 * g)), value, resp);
      grpt.check(resp === 2'b00 && value === want, $sformatf(
                 "GROUP_CAUSE[%0d] %h, the model's %h", g, value, want));
      want = rmodel.corr_count(g);
      env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h030 + 12'(4 * g)), value, resp);
      grpt.check(resp === 2'b00 && value === want, $sformatf(
                 "CORR_COUNT[%0d] %h, the model's %h", g, value, want));
      want = rmodel.uncorr_count(g);
      env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h040 + 12'(4 * g)), value, resp);
      grpt.check(resp === 2'b00 && value === want, $sformatf(
                 "UNCORR_COUNT[%0d] %h, the model's %h", g, value, want));
    end
    want = '0;
    for (int unsigned g = 0; g < n / 2; g++) begin
      logic [1:0] s;
      s         = rmodel.status(g);
      want[g]   = s[0];
      want[8+g] = s[1];
    end
    env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h054), value, resp);
    grpt.check(resp === 2'b00 && value === want, $sformatf(
               "recovery STATUS %h, the model's %h", value, want));
  endtask

  // The figures of the latency mode: per kind, the worst and mean cycles from the mismatch to
  // the first fetch of recoveries with nothing outstanding.
  function void report_latency();
    string       kind_name;
    longint      worst;
    longint      sum;
    int unsigned cnt;
    int unsigned other;
    kind_name = triples ? "triple" : "dual";
    worst = 0;
    sum = 0;
    cnt = 0;
    other = 0;
    for (int unsigned k = 0; k < num_groups(); k++) begin
      foreach (rtrack[k].latency[i]) begin
        if (i < rtrack[k].outstanding_at.size() && rtrack[k].outstanding_at[i]) begin
          other++;
          continue;
        end
        cnt++;
        sum += rtrack[k].latency[i];
        if (rtrack[k].latency[i] > worst) worst = rtrack[k].latency[i];
      end
    end
    $display(
      "%s",
      $sformatf(
        {"FIGURE recovery %s: mismatch to first resumed fetch, nothing outstanding: worst %0d ",
         "cycles, mean %0.1f over %0d recoveries (target <= %0d); %0d more with an access ",
         "outstanding"}, kind_name, worst, (cnt > 0) ? real'(sum) / cnt : 0.0, cnt, LatencyTarget,
          other));
    grpt.check(cnt >= 3, $sformatf("only %0d recoveries with nothing outstanding", cnt));
    grpt.check(worst <= LatencyTarget, $sformatf(
               "recovery took %0d cycles, target %0d", worst, LatencyTarget));
  endfunction

  virtual task body();
    int unsigned recovered;
    int unsigned failed_sc;
    fork
      model_run();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    for (int unsigned c = 0; c < n; c++) begin
      loop_lo[c] = env.prog_symbol(c, "tb_rec_loop");
      loop_hi[c] = env.prog_symbol(c, "tb_rec_loop_end");
      lr_pc[c]   = '0;
    end
    if (mode == "lrsc") begin
      for (int unsigned c = 0; c < n; c++) begin
        int unsigned p;
        p                     = main_of[c];
        lr_pc[c]              = env.prog_symbol(p, "tb_lrsc_lr");
        env.mon[c].sc_pc      = env.prog_symbol(p, "tb_lrsc_sc");
        env.mon[c].sb.skip_lo = env.prog_symbol(p, "tb_lrsc_fix");
        env.mon[c].sb.skip_hi = env.prog_symbol(p, "tb_lrsc_fix_end");
      end
    end
    set_modes();
    env.boot();
    for (int unsigned i = 0; i < upsets; i++) begin
      bit          applied;
      int unsigned k;
      k = $urandom_range(num_groups() - 1, 0);
      while (!groups[k]) k = (k + 1) % num_groups();
      one_upset(k, $urandom_range(triples ? 2 : 1, 0), targets[$urandom_range(targets.size()-1, 0)],
                applied);
      if (!applied) $display("upset %0d: group %0d had left its loop or is held", i, k);
    end
    wait_ends();
    end_run();
    recovered = 0;
    failed_sc = 0;
    for (int unsigned k = 0; k < num_groups(); k++) recovered += rtrack[k].recoveries;
    for (int unsigned c = 0; c < n; c++) begin
      if (!helper[c]) failed_sc += env.mon[c].sc_failed;
      grpt.check(!env.mon[c].sc_fail_expected, $sformatf(
                 "core %0d: an SC expected to fail after a recovery never came", c));
    end
    $display("recovery: %0d upsets applied, %0d recoveries, %0d restarts, %0d latent at the end",
             done_upsets, recovered, rtrack[0].restarts, masked_upsets);
    begin
      int unsigned alone;
      int unsigned quiesced;
      int unsigned deferred;
      alone    = 0;
      quiesced = 0;
      deferred = 0;
      for (int unsigned k = 0; k < num_groups(); k++) begin
        alone += rtrack[k].alone_cycles;
        quiesced += rtrack[k].quiesce_cycles;
        deferred += rtrack[k].deferred_count;
      end
      $display("%s", $sformatf(
               {"recovery: %0d cycles with a member held alone, %0d with the majority quiesced, ",
                "%0d accesses deferred"}, alone, quiesced, deferred));
      // every first outvote of a triple holds its member alone and quiesces the majority
      if (triples && recovered > 0) begin
        grpt.check(alone > 0 && quiesced > 0, "no triple member held alone, no quiesce");
      end
    end
    grpt.check(done_upsets >= (upsets + 1) / 2, $sformatf(
               "only %0d of %0d upsets applied", done_upsets, upsets));
    // most upsets reach an output and are recovered (a held group ends the run's recoveries)
    grpt.check(recovered >= (done_upsets + 1) / 2 || group_held.or() != 0, $sformatf(
               "only %0d recoveries for %0d upsets", recovered, done_upsets));
    if (mode == "latency") report_latency();
    if (mode == "second") begin
      int unsigned restarts;
      restarts = 0;
      for (int unsigned k = 0; k < num_groups(); k++) restarts += rtrack[k].restarts;
      grpt.check(restarts > 0, "no recovery restarted");
    end
    if (mode == "lrsc") begin
      $display("LR/SC: %0d SCs failed after a recovery, %0d expected", failed_sc, sc_fail_expected);
      grpt.check(sc_fail_expected > 0, "no reservation spanned a recovery");
      grpt.check(failed_sc == sc_fail_expected, $sformatf(
                 "%0d SCs failed after recoveries, %0d expected", failed_sc, sc_fail_expected));
    end
    check_recovery_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
