// top_test_rec_held_split: the split of a held group after an uncorrectable backup word
// (rapid recovery document, Sequence controller: a pair with an uncorrectable word stays held,
// RecHeld, left only by the split; redundancy unit document, Mode requests case 9 and Leaving
// the held state). Pair 0 (+rec_groups=1 at flow-offload: the other cores run alone) runs
// top_rec_work.S. While its main core runs the loop, a helper's output bundle is upset for one
// cycle and two bits of a PC or machine-state word of the frozen set are inverted in the drain:
// the check finds the word uncorrectable (FaultBackupUncorr), the pair stays held (RecHeld,
// against the recovery model every cycle). After 300 cycles held the host writes PAIR_MODE[0]
// with EN = 0: in the cycle after the redundancy unit's page accepts the write (top_inject_if
// hmr_reg_*) every member is cleared for one cycle, with the hold, and in no other cycle; the
// recovery model's controller is idle again (the split); from the next cycle each member runs
// alone from its own boot address (its first fetch request there), so the main core runs its
// program again from its entry and the helper its own program, both compared with Spike from
// their first record. The held run's loop made no access to the shared AMO word (the program's
// shared increments come after the loop), so the end checks of top_test_recovery apply to the
// two programs as to every other: exit values, Spike's traces, the memory image, the accesses
// sent once (counted from the clear), the fault log, the mode registers (PAIR_MODE[0] 0, HELD
// 0), the replay log empty in the cycle after the split's clear (flushed; read later through
// the page it may hold the split cores' own accesses), GROUP_STATE[0] idle, and the recovery
// page against the model.
class top_test_rec_held_split extends top_test_recovery;
  longint      split_cycle;
  int unsigned clear_cycles[MaxCores];
  bit          fetch_seen[MaxCores];
  bit          fetch_ok[MaxCores];

  function new(top_cfg cfg);
    super.new(cfg);
    split_cycle = -1;
    foreach (clear_cycles[c]) begin
      clear_cycles[c] = 0;
      fetch_seen[c]   = 1'b0;
      fetch_ok[c]     = 1'b0;
    end
  endfunction

  // The split's clear cycle E (the cycle after the accepted write): the bench's model of the
  // pair stops before it (the members' clear and hold are checked here), the pair is
  // independent from E + 1. The fetches of each member after E.
  task watch_split();
    longint e;
    e = -1;
    forever begin
      @(posedge env.ctrl.clk_core_i);
      #0.2;
      if (e < 0 && inj.hmr_reg_valid === 1'b1 && inj.hmr_reg_ready === 1'b1 &&
          inj.hmr_reg_we === 1'b1 && inj.hmr_reg_offset === HmrPairMode0 &&
          inj.hmr_reg_be[0] === 1'b1 && inj.hmr_reg_wdata[0] === 1'b0) begin
        e = env.ctrl.cycle + 1;
        $display("[cycle %0d] PAIR_MODE[0] EN = 0 accepted", env.ctrl.cycle);
      end
      for (int unsigned m = 0; m < 2; m++) begin
        int unsigned c;
        c = pair_member(0, m);
        if (inj.core_clear[c] === 1'b1) begin
          clear_cycles[c]++;
          grpt.check(env.ctrl.cycle == e && inj.core_hold[c] === 1'b1, $sformatf(
                     "cycle %0d: core %0d cleared (hold %b), the split's clear cycle is %0d",
                     env.ctrl.cycle, c, inj.core_hold[c], e));
        end
        if (e >= 0 && env.ctrl.cycle > e && !fetch_seen[c] &&
            inj.slot_out[c].fetch_req_valid === 1'b1) begin
          fetch_seen[c] = 1'b1;
          fetch_ok[c]   = inj.slot_out[c].fetch_req.addr === cfg.fab_base(c);
          $display("[cycle %0d] core %0d: first fetch after the split at %h", env.ctrl.cycle, c,
                   inj.slot_out[c].fetch_req.addr);
        end
      end
      // The split flushes the log with the clear: empty from the next cycle. Read through the
      // page later, it may hold the split cores' own accesses again (it logs in every mode).
      if (e >= 0 && env.ctrl.cycle == e + 1) begin
        grpt.check(inj.rec_log_entries0 === 4'd0, $sformatf(
                   "replay log of group slot 0 holds %0d entries after the split: flushed expected",
                   inj.rec_log_entries0));
      end
      if (e >= 0 && env.ctrl.cycle == e) begin
        // the clear cycle: the members are held and cleared, no longer a group
        model_on = 1'b0;
        #0.15;
        count_accesses();
        prev_reg_valid = inj.reg_req_valid;
        prev_fab_valid = inj.fab_req_valid;
        split_pair();
        split_cycle = e;
        model_on    = 1'b1;
      end
    end
  endtask

  // The bench's state after the split: pair 0 independent, its controller idle, both members
  // running their own programs from their first record.
  function void split_pair();
    int unsigned h;
    string       base;
    h          = pair_member(0, 1);
    pair_on[0] = 1'b0;
    held[0]    = 1'b0;
    update_groups();
    rmodel.split(0);
    rtrack[0].active       = 1'b0;
    rtrack[0].held_forever = 1'b0;
    rtrack[0].replaying    = 1'b0;
    rtrack[0].outstanding  = 0;
    group_held[0]          = 1'b0;
    for (int unsigned m = 0; m < 2; m++) begin
      int unsigned c;
      c              = pair_member(0, m);
      ends[c]        = 1'b1;
      free_from[c]   = -1;
      acc_left[c]    = 0;
      acc_pending[c] = 0;
    end
    env.mon[0].restart();
    // the helper runs its own program now
    base = $sformatf("%s/core%0d", cfg.prog, h);
    env.mon[h].tohost = env.read_tohost({base, ".plusargs"});
    env.mon[h].sb.expected.delete();
    env.mon[h].sb.load({base, ".exp"});
    env.mon[h].restart();
    loop_lo[h] = env.prog_symbol(h, "tb_rec_loop");
    loop_hi[h] = env.prog_symbol(h, "tb_rec_loop_end");
  endfunction

  virtual task body();
    bit          ok;
    longint      cyc;
    int unsigned waited;
    logic [31:0] value;
    logic [ 1:0] resp;
    fork
      model_run();
      watch_split();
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
    waited = 0;
    while (!in_loop(
        0
    ) && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(in_loop(0), "pair 0 never ran its loop");
    repeat ($urandom_range(200, 20)) @(posedge env.ctrl.clk_core_i);
    mark_upset(0, 1'b0, env.ctrl.cycle);
    upset_next_pc(pair_member(0, 1), cyc);
    upset_backup(0, 2);
    done_upsets++;
    repeat (300) @(posedge env.ctrl.clk_core_i);
    grpt.check(rtrack[0].held_forever, "pair 0 with an uncorrectable backup word is not held");
    hold_group(0);
    check_mode_regs("with pair 0 held");
    check_recovery_regs();
    // the split of the held pair
    hmr_write(HmrPairMode0, 32'h0);
    repeat (20) @(posedge env.ctrl.clk_core_i);
    grpt.check(split_cycle >= 0, "the split's clear cycle was not seen");
    for (int unsigned m = 0; m < 2; m++) begin
      int unsigned c;
      c = pair_member(0, m);
      grpt.check(clear_cycles[c] == 1, $sformatf("core %0d cleared in %0d cycles by the split", c,
                                                 clear_cycles[c]));
      grpt.check(fetch_seen[c] && fetch_ok[c], $sformatf(
                 "core %0d: first fetch after the split seen %0d, at its boot address %0d", c,
                 fetch_seen[c], fetch_ok[c]));
    end
    check_mode_regs("after the split of the held pair");
    env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h010), value, resp);
    grpt.check(resp === 2'b00 && value[2:0] === 3'd0 && !value[4],
               $sformatf("GROUP_STATE[0] %h after the split: idle, not replaying expected", value));
    wait_ends();
    end_run();
    check_recovery_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
