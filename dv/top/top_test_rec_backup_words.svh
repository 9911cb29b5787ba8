// top_test_rec_backup_words: upsets of backup words that the other recovery tests leave out
// (rapid recovery document, Backup set: Words, Writing, Check with in-place correction). Every
// pair (+rec_kind=pair) or triple (+rec_kind=triple) runs top_rec_work.S; +rec_upsets times,
// while a group's main core runs the loop:
// * +rec_bk=rf: a register word (x1 .. x31, words 0 .. 30) of the frozen set: a helper's output
//   bundle is upset for one cycle (one next-PC bit, the trigger in cycle t) and one data bit of
//   a random register word is inverted in cycle t + 1, before check beat 0 reads words 0 .. 15
//   in that cycle (beat 1, words 16 .. 31, in t + 2). The check corrects it in place and counts
//   it (CORR_COUNT, FaultBackupCorr), and the restore, which reads the data bits without a
//   decoder, writes Spike's value of that register: a word restored uncorrected fails the
//   tracker's comparison of every restored register with Spike.
// * +rec_bk=idle: a backup word upset outside a sequence, 60 .. 300 cycles before an output
//   upset of a helper starts a recovery, three kinds in turn: one data bit of the word of a
//   register that the loop does not write (it stays in the set until its check corrects and
//   counts it), two bits of a PC or machine-state word, one bit of the word of a register that
//   the loop writes (both rewritten by the next accepted report: the next check finds nothing,
//   and a double error left in the set would hold a pair). The tracker keeps each upset word until an
//   accepted report rewrites it (the PC and machine-state words every cycle, a register word
//   when the report writes that register) and hands those still there to the recovery model at
//   the next trigger.
// Checks: those of top_test_recovery (recovery model and tracker every cycle, every restored
// register and the PC against Spike, Spike from each rollback record, the memory image,
// accesses sent once, the fault log with FaultBackupCorr where the model logs it, CORR_COUNT,
// UNCORR_COUNT, STATUS, GROUP_STATE), and per mode: every rf upset corrected; in idle mode at
// least one upset word checked and one rewritten.
class top_test_rec_backup_words extends top_test_recovery;
  // registers that top_rec_work.S's loop does not write: s0, s1, s2 .. s5, s9 .. s11
  localparam int unsigned QuietRegs[10] = '{8, 9, 18, 19, 20, 21, 25, 26, 27, 28};
  // registers that the loop writes in every iteration: a2 .. a7
  localparam int unsigned BusyRegs[6] = '{12, 13, 14, 15, 16, 17};

  string bk_mode;
  int unsigned rf_upsets;
  int unsigned idle_upsets;

  function new(top_cfg cfg);
    super.new(cfg);
    bk_mode = "rf";
    void'($value$plusargs("rec_bk=%s", bk_mode));
    rf_upsets   = 0;
    idle_upsets = 0;
  endfunction

  // Inverts the bits of mask in word w of backup set k at the next rising edge (tb_top serves
  // the request 0.2 ns after it, the tracker's step of each cycle comes 0.3 ns after it, so the
  // tracker learns of the upset before the cycle in which it is made); returns the cycle.
  task backup_flip(int unsigned k, int unsigned w, logic [63:0] mask, int unsigned bits,
                   output longint cyc);
    @(posedge env.ctrl.clk_core_i);
    #0.25;
    inj.bk_done   = 1'b0;
    inj.bk_word   = w;
    inj.bk_mask   = mask;
    inj.bk_req[k] = 1'b1;
    cyc           = env.ctrl.cycle + 1;
    rtrack[k].upset_word(w, bits, cyc);
    @(posedge env.ctrl.clk_core_i);
    #0.25;
    inj.bk_req[k] = 1'b0;
    grpt.check(inj.bk_done && inj.bk_cycle == cyc, $sformatf(
               "backup upset of group %0d served %0d in cycle %0d, expected %0d", k, inj.bk_done,
               inj.bk_cycle, cyc));
    $display("[cycle %0d] backup upset of group %0d: word %0d mask %h", cyc, k, w, mask);
  endtask

  task wait_loop(int unsigned k, output bit ok);
    int unsigned waited;
    waited = 0;
    while (!(in_loop(
        k
    ) && !rtrack[k].active && !rtrack[k].replaying) && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    ok = in_loop(k) && !rtrack[k].active && !rtrack[k].replaying && !group_held[k];
  endtask

  task wait_recovery(int unsigned k, int unsigned rec_before);
    int unsigned waited;
    waited = 0;
    while ((rtrack[k].recoveries == rec_before || rtrack[k].active) && waited < 4000 &&
           !rtrack[k].held_forever) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    if (rtrack[k].held_forever) hold_group(k);
    grpt.check(rtrack[k].recoveries > rec_before, $sformatf("group %0d: no recovery", k));
  endtask

  // A register word of the frozen set, upset in the cycle after the trigger.
  task rf_upset(int unsigned k);
    bit          ok;
    int unsigned rec_before;
    int unsigned w;
    longint      cyc;
    dl_hmr_pkg::core_out_t mask;
    wait_loop(k, ok);
    if (!ok) return;
    repeat ($urandom_range(200, 20)) @(posedge env.ctrl.clk_core_i);
    wait_loop(k, ok);
    if (!ok) return;
    rec_before = rtrack[k].recoveries;
    mark_upset(k, triples, env.ctrl.cycle);
    // the force request made now (after this edge's service) is served at the next edge: the
    // trigger cycle t; the backup request made after that edge is served at the edge of t + 1
    #0.25;
    mask = '0;
    mask.backup.next_pc[$urandom_range(31, 1)] = 1'b1;
    inj.force_done                            = 1'b0;
    inj.force_mask                            = mask;
    inj.force_need_data                       = 1'b0;
    inj.force_need_fetch                      = 1'b0;
    inj.force_req[member(k, $urandom_range(triples ? 2 : 1, 1))] = 1'b1;
    @(posedge env.ctrl.clk_core_i);
    #0.25;
    w = $urandom_range(30, 0);
    inj.bk_done   = 1'b0;
    inj.bk_word   = w;
    inj.bk_mask   = 64'(1) << $urandom_range(31, 0);
    inj.bk_req[k] = 1'b1;
    @(posedge env.ctrl.clk_core_i);
    #0.25;
    inj.bk_req[k] = 1'b0;
    grpt.check(inj.bk_done && inj.force_done, "bundle or backup upset not served");
    cyc = inj.bk_cycle;
    grpt.check(cyc == inj.force_cycle + 1, $sformatf(
               "register-word upset in cycle %0d, the trigger in %0d", cyc, inj.force_cycle));
    rtrack[k].upset_corr++;
    rf_upsets++;
    done_upsets++;
    $display("[cycle %0d] backup upset of group %0d: register word %0d (x%0d) mask %h", cyc, k,
             w, w + 1, inj.bk_mask);
    wait_recovery(k, rec_before);
  endtask

  // A word upset outside a sequence, then the recovery whose check reads the set.
  task idle_upset(int unsigned k);
    bit          ok;
    int unsigned rec_before;
    int unsigned w;
    int unsigned bits;
    int unsigned kind;
    logic [63:0] mask;
    longint      cyc;
    wait_loop(k, ok);
    if (!ok) return;
    repeat ($urandom_range(100, 10)) @(posedge env.ctrl.clk_core_i);
    wait_loop(k, ok);
    if (!ok) return;
    // the three kinds in turn, so that every run makes each
    kind = idle_upsets % 3;
    case (kind)
      0: begin
        w    = QuietRegs[$urandom_range(9, 0)] - 1;
        bits = 1;
        mask = 64'(1) << $urandom_range(31, 0);
      end
      1: begin
        int unsigned b0;
        w    = $urandom_range(81, 31);
        bits = 2;
        b0   = $urandom_range(38, 0);
        mask = (64'(1) << b0) | (64'(1) << ((b0 + $urandom_range(38, 1)) % 39));
      end
      default: begin
        w    = BusyRegs[$urandom_range(5, 0)] - 1;
        bits = 1;
        mask = 64'(1) << $urandom_range(31, 0);
      end
    endcase
    backup_flip(k, w, mask, bits, cyc);
    idle_upsets++;
    repeat ($urandom_range(300, 60)) @(posedge env.ctrl.clk_core_i);
    wait_loop(k, ok);
    if (!ok) return;
    rec_before = rtrack[k].recoveries;
    mark_upset(k, triples, env.ctrl.cycle);
    upset_next_pc(member(k, $urandom_range(triples ? 2 : 1, 1)), cyc);
    done_upsets++;
    wait_recovery(k, rec_before);
  endtask

  virtual task body();
    int unsigned rewritten;
    int unsigned checked;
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
    for (int unsigned i = 0; i < upsets; i++) begin
      if (bk_mode == "idle") idle_upset(i % num_groups());
      else rf_upset(i % num_groups());
    end
    wait_ends();
    end_run();
    rewritten = 0;
    checked   = 0;
    for (int unsigned k = 0; k < num_groups(); k++) begin
      rewritten += rtrack[k].pend_rewritten;
      checked += rtrack[k].pend_checked;
    end
    $display("backup words: %0d register words in the frozen set, %0d upsets outside a %s",
             rf_upsets, idle_upsets, $sformatf(
             "sequence (%0d rewritten by a report, %0d read by a check)", rewritten, checked));
    if (bk_mode == "idle") begin
      grpt.check(idle_upsets >= (upsets + 1) / 2 && rewritten > 0 && checked > 0, $sformatf(
                 "idle upsets %0d: %0d rewritten, %0d checked", idle_upsets, rewritten, checked));
    end else begin
      grpt.check(rf_upsets >= (upsets + 1) / 2, $sformatf("only %0d register-word upsets",
                                                            rf_upsets));
    end
    check_recovery_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
