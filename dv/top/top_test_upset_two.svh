// top_test_upset_two: a triple held on purpose, two of its members upset differently in the
// same cycle (redundancy unit document, Triple mode: two differing members; rapid recovery
// document, Triggers and Uncorrectable word). Every triple runs top_rec_work.S in triple mode
// (policy DEFER_TRIPLE = 0). While a triple's main core runs the loop, two members a and b
// (random, a != b) are upset for the same cycle: a's output bundle in one data request address
// bit i (in a cycle where a presents a request) and, requested at the same time, b's EX/MEM
// register in another address bit j of the access it holds (the request b presents when that
// access leaves, which is the cycle of a's request). Both differ from the bitwise majority in
// that cycle, so the triple has no trustworthy majority:
// the boundary model (top_group_base) expects its main slot gated like a mismatching pair's in
// that cycle and the triple held from the next (HELD, no request, no commit), one
// FaultTripleOutvote entry with the lower of a and b, MULTI and MEMBERS = {a, b}, OUTVOTED
// = {a, b}, the group slot's fault output and code from the next cycle and the host interrupt;
// the recovery controller model and the tracker check the sequence that follows (held at
// once, no quiesce: the majority is not trusted).
// * +two_mode=recover (default): +rec_upsets such double upsets, each in a random triple; each
//   check is clean, so the triple is rolled back, restored and released (HELD and OUTVOTED
//   clear) and runs on to Spike's result.
// * +two_mode=held: one double upset of triple 0 and, in its drain (the set frozen), two bits
//   of a PC or machine-state word of its backup set: the check finds the word uncorrectable
//   (FaultBackupUncorr) and, since the majority was held, the triple stays held (RecHeld; no
//   software path). The host reads TRIPLE_MODE (HELD, OUTVOTED), GROUP_STATUS and the recovery
//   page, then splits the held triple (TRIPLE_MODE[0] EN = 0, case 9 of the mode requests):
//   every member is cleared once, with the hold, in the cycle after the page accepts the write,
//   and then runs alone from its own boot address its own program from its first record; the
//   replay log is empty in the cycle after that clear (flushed) and GROUP_STATE[0] reads idle.
// The end checks are top_test_recovery's: exit values, Spike's traces, the memory image, every
// access sent once, the fault log (with MEMBERS), fault outputs, the recovery page.
class top_test_upset_two extends top_test_recovery;
  string       two_mode;
  int unsigned doubles;
  int unsigned same_cycle;
  longint      split_cycle;
  int unsigned clear_cycles[MaxCores];
  bit          fetch_seen[MaxCores];
  bit          fetch_ok[MaxCores];

  function new(top_cfg cfg);
    super.new(cfg);
    two_mode = "recover";
    void'($value$plusargs("two_mode=%s", two_mode));
    check_members = 1'b1;
    doubles       = 0;
    same_cycle    = 0;
    split_cycle   = -1;
    foreach (clear_cycles[c]) begin
      clear_cycles[c] = 0;
      fetch_seen[c]   = 1'b0;
      fetch_ok[c]     = 1'b0;
    end
  endfunction

  // Two members of triple k upset for one cycle, differently; applied = 0 when the triple left
  // its loop first.
  task double_upset(int unsigned k, output bit applied);
    int unsigned           a;
    int unsigned           b;
    int unsigned           bit_a;
    int unsigned           bit_b;
    int unsigned           waited;
    int unsigned           rec_before;
    dl_hmr_pkg::core_out_t mask;
    applied = 1'b0;
    waited  = 0;
    while (!(in_loop(k) && !rtrack[k].active && !rtrack[k].replaying) && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    if (!in_loop(k)) return;
    repeat ($urandom_range(200, 20)) @(posedge env.ctrl.clk_core_i);
    if (!in_loop(k) || rtrack[k].active || rtrack[k].replaying) return;
    a     = $urandom_range(2, 0);
    b     = (a + $urandom_range(2, 1)) % 3;
    bit_a = $urandom_range(9, 2);
    bit_b = 2 + (bit_a - 2 + $urandom_range(7, 1)) % 8;
    rec_before = rtrack[k].recoveries;
    mark_upset(k, 1'b1, env.ctrl.cycle);
    mask = '0;
    mask.data_req.addr[bit_a] = 1'b1;
    // both requests in the same time step: each is served in the first cycle its core holds an
    // access, which the members of a triple do in the same cycle
    inj.force_done                  = 1'b0;
    inj.force_mask                  = mask;
    inj.force_need_data             = 1'b1;
    inj.force_need_fetch            = 1'b0;
    inj.pipe_done                   = 1'b0;
    inj.pipe_field                  = 1;
    inj.pipe_bit                    = bit_b;
    inj.force_req[member(k, a)]     = 1'b1;
    inj.pipe_req[member(k, b)]      = 1'b1;
    waited = 0;
    while (!(inj.force_done && inj.pipe_done) && waited < 5000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    inj.force_req[member(k, a)] = 1'b0;
    inj.pipe_req[member(k, b)]  = 1'b0;
    grpt.check(inj.force_done && inj.pipe_done, $sformatf(
               "triple %0d: the upsets of members %0d and %0d were not both applied", k, a, b));
    $display({"[cycle %0d] triple %0d: member %0d's bundle (address bit %0d); [cycle %0d] ",
              "member %0d's EX/MEM address bit %0d"}, inj.force_cycle, k, a, bit_a,
             inj.pipe_cycle, b, bit_b);
    if (inj.force_cycle == inj.pipe_cycle) same_cycle++;
    applied = 1'b1;
    done_upsets++;
    doubles++;
    if (two_mode == "held") begin
      upset_backup(k, 2);
      return;
    end
    waited = 0;
    while (rtrack[k].recoveries == rec_before && !rtrack[k].held_forever && waited < 3000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(rtrack[k].recoveries > rec_before, $sformatf(
               "triple %0d: no recovery within 3000 cycles of the double upset", k));
    grpt.check(outvoted[k] == 3'b000 && !held_t[k], $sformatf(
               "triple %0d after the release: OUTVOTED %b, held %0d", k, outvoted[k], held_t[k]));
  endtask

  // The held triple's split: the clear cycle E (the cycle after the accepted write) and the
  // members' first fetches after it.
  task watch_split();
    longint e;
    e = -1;
    forever begin
      @(posedge env.ctrl.clk_core_i);
      #0.2;
      if (e < 0 && inj.hmr_reg_valid === 1'b1 && inj.hmr_reg_ready === 1'b1 &&
          inj.hmr_reg_we === 1'b1 && inj.hmr_reg_offset === HmrTripleMode0 &&
          inj.hmr_reg_be[0] === 1'b1 && inj.hmr_reg_wdata[0] === 1'b0) begin
        e = env.ctrl.cycle + 1;
        $display("[cycle %0d] TRIPLE_MODE[0] EN = 0 accepted", env.ctrl.cycle);
      end
      for (int unsigned m = 0; m < 3; m++) begin
        int unsigned c;
        c = triple_member(0, m);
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
        model_on = 1'b0;
        #0.15;
        count_accesses();
        prev_reg_valid = inj.reg_req_valid;
        prev_fab_valid = inj.fab_req_valid;
        split_triple();
        split_cycle = e;
        model_on    = 1'b1;
      end
    end
  endtask

  // The bench's state after the split: triple 0 independent, its controller idle, every member
  // running its own program from its first record.
  function void split_triple();
    triple_on[0] = 1'b0;
    held_t[0]    = 1'b0;
    outvoted[0]  = 3'b000;
    update_groups();
    rmodel.split(0);
    rtrack[0].active       = 1'b0;
    rtrack[0].held_forever = 1'b0;
    rtrack[0].replaying    = 1'b0;
    rtrack[0].outstanding  = 0;
    group_held[0]          = 1'b0;
    for (int unsigned m = 0; m < 3; m++) begin
      int unsigned c;
      string       base;
      c              = triple_member(0, m);
      ends[c]        = 1'b1;
      free_from[c]   = -1;
      acc_left[c]    = 0;
      acc_pending[c] = 0;
      if (m > 0) begin
        base = $sformatf("%s/core%0d", cfg.prog, c);
        env.mon[c].tohost = env.read_tohost({base, ".plusargs"});
        env.mon[c].sb.expected.delete();
        env.mon[c].sb.load({base, ".exp"});
        loop_lo[c] = env.prog_symbol(c, "tb_rec_loop");
        loop_hi[c] = env.prog_symbol(c, "tb_rec_loop_end");
      end
      env.mon[c].restart();
    end
  endfunction

  virtual task body();
    bit          applied;
    logic [31:0] value;
    logic [ 1:0] resp;
    fork
      model_run();
    join_none
    if (two_mode == "held") begin
      fork
        watch_split();
      join_none
    end
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    for (int unsigned c = 0; c < n; c++) begin
      loop_lo[c] = env.prog_symbol(c, "tb_rec_loop");
      loop_hi[c] = env.prog_symbol(c, "tb_rec_loop_end");
    end
    set_modes();
    env.boot();
    if (two_mode == "held") begin
      double_upset(0, applied);
      grpt.check(applied, "triple 0 never ran its loop");
      repeat (300) @(posedge env.ctrl.clk_core_i);
      grpt.check(rtrack[0].held_forever,
                 "triple 0 with two differing members and an uncorrectable word is not held");
      hold_group(0);
      check_mode_regs("with triple 0 held");
      check_recovery_regs();
      hmr_write(HmrTripleMode0, 32'h0);
      repeat (20) @(posedge env.ctrl.clk_core_i);
      grpt.check(split_cycle >= 0, "the split's clear cycle was not seen");
      for (int unsigned m = 0; m < 3; m++) begin
        int unsigned c;
        c = triple_member(0, m);
        grpt.check(clear_cycles[c] == 1, $sformatf("core %0d cleared in %0d cycles by the split",
                                                   c, clear_cycles[c]));
        grpt.check(fetch_seen[c] && fetch_ok[c], $sformatf(
                   "core %0d: first fetch after the split seen %0d, at its boot address %0d", c,
                   fetch_seen[c], fetch_ok[c]));
      end
      check_mode_regs("after the split of the held triple");
      env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h010), value, resp);
      grpt.check(resp === 2'b00 && value[2:0] === 3'd0 && !value[4], $sformatf(
                 "GROUP_STATE[0] %h after the split: idle, not replaying expected", value));
    end else begin
      for (int unsigned i = 0; i < upsets; i++) begin
        double_upset($urandom_range(num_triples - 1, 0), applied);
        if (!applied) $display("double upset %0d: the triple had left its loop", i);
      end
    end
    wait_ends();
    end_run();
    $display("upset_two: %0d double upsets, %0d applied in one cycle, %0d recoveries", doubles,
             same_cycle, rtrack[0].recoveries + (num_triples > 1 ? rtrack[1].recoveries : 0));
    // the EX/MEM upset may come a few cycles before the access leaves its register; the event
    // with MULTI and two MEMBERS below shows that both members differed in one cycle
    grpt.check(doubles > 0, "no double upset applied");
    // each double upset: one FaultTripleOutvote entry with MULTI and both members
    begin
      int unsigned multi;
      multi = 0;
      foreach (events[i]) begin
        if (events[i].code == CodeTriple && events[i].multi && $countones(events[i].members) == 2)
          multi++;
      end
      grpt.check(multi == doubles, $sformatf("%0d two-member events for %0d double upsets", multi,
                                             doubles));
    end
    check_recovery_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
