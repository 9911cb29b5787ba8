// top_test_rec_resync: software's re-synchronization request (RESYNC) and the policy that defers
// a triple's re-synchronization (POLICY.DEFER_TRIPLE), rapid recovery document, Registers,
// Sequence controller, When the hold starts, Outvoted member. Every triple runs top_rec_work.S.
// * +rec_defer=0: +rec_upsets times, while a triple runs its loop with nothing outvoted, the
//   host writes RESYNC with the triple's bit: in the cycle after the recovery page accepts the
//   write the triple starts a sequence like an outvote whose majority stands (quiesced until
//   its check ends, then held and cleared, restored, released), GROUP_CAUSE code 0, no fault
//   event; the rollback re-executes from the backup set and the log.
// * +rec_defer=1: POLICY.DEFER_TRIPLE is written 1 before the cores start. +rec_upsets times, a
//   helper's output bundle is upset for one cycle (one next-PC bit): FaultTripleOutvote, no
//   sequence, the member held alone from the next cycle (no commit, no fetch or data response)
//   while the majority runs on 150 .. 400 cycles with its reports taken; TRIPLE_MODE's OUTVOTED
//   and the recovery page are read meanwhile. Then, alternately, another member's bundle is
//   upset (two differing members: FaultTripleOutvote with MULTI, held at once, a sequence) or
//   the host writes RESYNC (the standing majority quiesced; the held member cleared by the
//   sequence's clear). Every member is restored and the triple runs in lockstep again.
// The recovery controller model takes the RESYNC write in the cycle after the recovery page's
// acceptance (top_inject_if rec_reg_*) and the policy bit; every other check is
// top_test_recovery's (model and tracker every cycle, Spike from each rollback record, the
// memory image, accesses sent once, the fault log, the recovery page).
class top_test_rec_resync extends top_test_recovery;
  localparam logic [11:0] RecPolicy = 12'h008;
  localparam logic [11:0] RecResync = 12'h050;

  bit          defer;
  int unsigned resyncs;
  int unsigned deferred_outvotes;

  function new(top_cfg cfg);
    super.new(cfg);
    defer = 1'b0;
    void'($value$plusargs("rec_defer=%d", defer));
    resyncs           = 0;
    deferred_outvotes = 0;
  endfunction

  task rec_write(logic [11:0] offset, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(cfg.slv_reg(dl_pkg::PageRecovery, offset), value, resp);
    grpt.check(resp === 2'b00, $sformatf("PageRecovery +%h write: response %0d", offset, resp));
  endtask

  // The recovery page's accepted RESYNC writes: the bit of group slot g takes effect in the
  // cycle after the acceptance (sampled after the edge, before the model's step of the cycle).
  task watch_resync();
    forever begin
      @(posedge env.ctrl.clk_core_i);
      #0.2;
      if (inj.rec_reg_valid === 1'b1 && inj.rec_reg_ready === 1'b1 && inj.rec_reg_we === 1'b1 &&
          inj.rec_reg_offset === RecResync && inj.rec_reg_be[0] === 1'b1) begin
        for (int unsigned g = 0; g < n / 2; g++) begin
          if (inj.rec_reg_wdata[g] === 1'b1) rtrack[g].resync_at = env.ctrl.cycle + 1;
        end
        $display("[cycle %0d] RESYNC write %h accepted", env.ctrl.cycle, inj.rec_reg_wdata);
      end
    end
  endtask

  // Waits until triple k runs its loop, no sequence runs and its log does not replay.
  task wait_idle_loop(int unsigned k, output bit ok);
    int unsigned waited;
    waited = 0;
    while (!(in_loop(
        k
    ) && !rtrack[k].active && !rtrack[k].replaying) && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    ok = in_loop(k) && !rtrack[k].active && !rtrack[k].replaying;
  endtask

  // Waits for the next release of triple k after rec_before recoveries.
  task wait_recovery(int unsigned k, int unsigned rec_before, string what);
    int unsigned waited;
    waited = 0;
    while ((rtrack[k].recoveries == rec_before || rtrack[k].active) && waited < 4000 &&
           !rtrack[k].held_forever) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(rtrack[k].recoveries > rec_before, $sformatf(
               "triple %0d: no recovery after %s", k, what));
  endtask

  // A RESYNC write of triple k while it runs its loop, idle and not replaying.
  task resync_idle(int unsigned k);
    bit          ok;
    int unsigned rec_before;
    wait_idle_loop(k, ok);
    if (!ok) return;
    repeat ($urandom_range(300, 40)) @(posedge env.ctrl.clk_core_i);
    wait_idle_loop(k, ok);
    if (!ok) return;
    rec_before = rtrack[k].recoveries;
    rec_write(RecResync, 32'(1) << k);
    resyncs++;
    wait_recovery(k, rec_before, "a RESYNC write");
  endtask

  // DEFER_TRIPLE = 1: an outvoted helper held alone, then a second member or RESYNC.
  task deferred_outvote(int unsigned k, bit by_resync);
    bit          ok;
    int unsigned rec_before;
    int unsigned m;
    int unsigned other;
    longint      cyc;
    wait_idle_loop(k, ok);
    if (!ok) return;
    repeat ($urandom_range(200, 20)) @(posedge env.ctrl.clk_core_i);
    wait_idle_loop(k, ok);
    if (!ok) return;
    rec_before = rtrack[k].recoveries;
    // a helper: the main core's monitor gives the rollback point, so it must keep committing
    m = $urandom_range(2, 1);
    mark_upset(k, 1'b1, env.ctrl.cycle);
    upset_next_pc(member(k, m), cyc);
    done_upsets++;
    deferred_outvotes++;
    repeat ($urandom_range(400, 150)) @(posedge env.ctrl.clk_core_i);
    grpt.check(rtrack[k].recoveries == rec_before && !rtrack[k].active, $sformatf(
               "triple %0d: a sequence started on one outvoted member with DEFER_TRIPLE = 1", k));
    grpt.check(held_alone(member(k, m)), $sformatf(
               "core %0d of triple %0d not held alone with DEFER_TRIPLE = 1 (model)", member(k, m),
               k));
    check_mode_regs("with a member outvoted and deferred");
    check_recovery_regs();
    if (by_resync) begin
      rec_write(RecResync, 32'(1) << k);
      resyncs++;
      wait_recovery(k, rec_before, "RESYNC of a triple with a deferred outvote");
    end else begin
      other = (m == 1) ? 2 * $urandom_range(1, 0) : $urandom_range(1, 0);
      upset_next_pc(member(k, other), cyc);
      done_upsets++;
      wait_recovery(k, rec_before, "a second differing member");
    end
    grpt.check(!held_alone(member(k, m)), $sformatf(
               "core %0d still held alone after the recovery (model)", member(k, m)));
  endtask

  virtual task body();
    fork
      model_run();
      watch_resync();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    for (int unsigned c = 0; c < n; c++) begin
      loop_lo[c] = env.prog_symbol(c, "tb_rec_loop");
      loop_hi[c] = env.prog_symbol(c, "tb_rec_loop_end");
    end
    if (defer) begin
      rec_write(RecPolicy, 32'h1);
      for (int unsigned k = 0; k < MaxSlots; k++) resync_defer[k] = 1'b1;
    end
    set_modes();
    env.boot();
    for (int unsigned i = 0; i < upsets; i++) begin
      if (defer) deferred_outvote(i % num_groups(), i[0]);
      else resync_idle(i % num_groups());
    end
    wait_ends();
    end_run();
    $display("resync: %0d RESYNC writes, %0d deferred outvotes, %0d recoveries", resyncs,
             deferred_outvotes, rtrack[0].recoveries);
    grpt.check(resyncs >= (defer ? upsets / 2 : upsets) && resyncs > 0, $sformatf(
               "only %0d RESYNC writes made", resyncs));
    if (defer) begin
      grpt.check(deferred_outvotes == upsets, $sformatf(
                 "only %0d of %0d deferred outvotes made", deferred_outvotes, upsets));
    end
    check_recovery_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
