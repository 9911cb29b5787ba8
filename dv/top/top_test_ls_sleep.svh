// top_test_ls_sleep: sleep and wake in lockstep (architecture, Clocks and resets: the clock-gate
// enable belongs to the logical core; top-level document, the members sleep and wake in the same
// cycle; event-unit document, Blocking reads; work-queue document, blocking pop), and the
// redundancy unit's release input (redundancy unit document, Ports: group_release_i; Leaving the
// held state; top-level document, Group transitions). One group formed before boot (+rec_kind,
// +rec_groups of top_test_recovery: triple 0 or pair 0) beside independent cores, every core
// running top_ls_sleep.S: barrier 0 (participants: every logical core; the group arrives first),
// a WFI that the host ends with the core's MSIP once the core has slept 50 cycles, a blocking
// pop of the core's own queue (queue i has the affinity of the i-th logical core only) that the
// host fills once the core has slept 50 cycles in it. The boundary model of top_group_base runs
// every cycle (every member's input bundle is its main slot's, its gated clock the main core's,
// its commits the main core's, no bundle of the group differs); the unit monitor compares every
// blocking read, park and wake with the event and work-queue models. Here, every cycle: each
// core's gated clock (low just after the rising edge) counted per phase, from the next PC of its
// backup report; at the end every member of the group has slept at the barrier, every logical
// core in the WFI and in the pop, each has woken from it, and every helper has slept exactly the
// cycles its main core slept (outside the cycles from an upset to its release, in which the
// members are not compared).
// +ls_upset: once the group has slept 50 cycles in a phase, one helper's output bundle is upset
// for one cycle (one next-PC bit of its backup report): the recovery sequence withdraws the
// parked read (retry value, answered again from the replay log after the rollback, re-issued by
// the program; the WFI is re-executed), restores the group and releases it, and the group sleeps
// again. Each release of a recovery sequence (group_release of the recovery unit, observed) must
// come in the cycle the recovery controller model releases; in the next cycle the reservation
// clear of every member and the group event of its slot pulse, and neither pulses in any other
// cycle after the boot; HELD and OUTVOTED are clear after it (the boundary model).
// +ls_debug: once the group has slept 50 cycles in its WFI, the debug module halts it (its
// main core's hart): every member halts and commits nothing while halted; a single step moves
// every member by one commit; the resume lets the group sleep again before the host's MSIP.
// End checks: top_test_recovery's (exit values, Spike's traces outside the unit range, the
// memory image with each core's descriptor, every access once, the fault log, fault outputs,
// the recovery page), the queues empty, no barrier arrival left.
class top_test_ls_sleep extends top_test_recovery;
  localparam int unsigned NumPhases = 3;  // barrier, WFI, pop
  localparam int unsigned SleepBefore = 50;
  localparam logic [31:0] DcsrHaltReq = 32'h4000_00C3;

  bit          ls_upset;
  bit          ls_debug;
  top_debugger dbg;
  int unsigned debug_rounds;
  logic [31:0] ph_lo      [MaxCores] [NumPhases];
  logic [31:0] ph_hi      [MaxCores] [NumPhases];
  longint      asleep     [MaxCores] [NumPhases];
  int unsigned wakes      [MaxCores] [NumPhases];
  int          cur_phase  [MaxCores];
  int unsigned gated_run  [MaxCores];
  bit          was_gated  [MaxCores];
  int          was_phase  [MaxCores];
  longint      rel_cycle  [MaxSlots];
  int unsigned releases;
  int unsigned sleep_upsets;
  bit          watching;
  int unsigned logical[$];

  function new(top_cfg cfg);
    super.new(cfg);
    ls_upset     = $test$plusargs("ls_upset");
    ls_debug     = $test$plusargs("ls_debug");
    debug_rounds = 0;
    if (ls_debug) begin
      dbg = new(cfg, env, inj);
      for (int unsigned c = 0; c < n; c++) dbg.view.is_helper[c] = helper[c];
    end
    releases     = 0;
    sleep_upsets = 0;
    watching     = 1'b0;
    for (int unsigned c = 0; c < MaxCores; c++) begin
      cur_phase[c] = -1;
      was_phase[c] = -1;
      gated_run[c] = 0;
      was_gated[c] = 1'b0;
      for (int unsigned p = 0; p < NumPhases; p++) begin
        asleep[c][p] = 0;
        wakes[c][p]  = 0;
      end
    end
    foreach (rel_cycle[g]) rel_cycle[g] = -2;
    for (int unsigned c = 0; c < n; c++) if (!helper[c]) logical.push_back(c);
  endfunction

  function int phase_of(int unsigned c, logic [31:0] pc);
    for (int unsigned p = 0; p < NumPhases; p++) begin
      if (pc >= ph_lo[c][p] && pc < ph_hi[c][p]) return p;
    end
    return -1;
  endfunction

  // Every cycle, after the boundary model's check: sleep per phase, the release input's effects.
  task watch();
    forever begin
      @(posedge env.ctrl.clk_core_i);
      #0.35;
      if (!watching || env.in_reset || env.ctrl.rst_n !== 1'b1) continue;
      for (int unsigned c = 0; c < n; c++) begin
        bit gated;
        int p;
        gated = inj.core_clk[c] === 1'b0;
        p     = phase_of(c, inj.core_out[c].backup.next_pc);
        // between an upset and its release the members are compared with nothing (is_free)
        if (gated && p >= 0 && !is_free(c, env.ctrl.cycle)) asleep[c][p]++;
        if (was_gated[c] && !gated && was_phase[c] >= 0) wakes[c][was_phase[c]]++;
        gated_run[c] = (gated && p >= 0 && p == cur_phase[c]) ? gated_run[c] + 1 : 0;
        cur_phase[c] = p;
        was_gated[c] = gated;
        was_phase[c] = p;
      end
      for (int unsigned g = 0; g < MaxSlots; g++) begin
        logic [7:0] m;
        if (!group_active(g)) continue;
        m = triples ? triple_mask(g) : pair_mask(g);
        if (inj.group_release[g] === 1'b1) begin
          grpt.check(rtrack[g].model_release == env.ctrl.cycle, $sformatf(
                     "cycle %0d: group %0d released (recovery model's release at %0d)",
                     env.ctrl.cycle, g, rtrack[g].model_release));
          rel_cycle[g] = env.ctrl.cycle;
          releases++;
        end
        for (int unsigned c = 0; c < n; c++) begin
          bit want;
          want = m[c] && (env.ctrl.cycle == rel_cycle[g] + 1);
          if (!m[c]) continue;
          if (inj.resv_clear[c] !== want) begin
            grpt.error($sformatf("cycle %0d: core %0d reservation clear %b, expected %b",
                                 env.ctrl.cycle, c, inj.resv_clear[c], want));
          end
        end
        if (inj.group_event[g] !== (env.ctrl.cycle == rel_cycle[g] + 1)) begin
          grpt.error($sformatf("cycle %0d: group %0d event %b (release at %0d)", env.ctrl.cycle,
                               g, inj.group_event[g], rel_cycle[g]));
        end
      end
    end
  endtask

  // Waits until core c (a logical core) has slept SleepBefore cycles in phase p.
  task wait_asleep(int unsigned c, int unsigned p);
    int unsigned waited;
    waited = 0;
    while (!(gated_run[c] >= SleepBefore && cur_phase[c] == int'(p)) && waited < 100000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(gated_run[c] >= SleepBefore, $sformatf("core %0d never slept in phase %0d", c, p));
  endtask

  // One helper of group k upset while the group sleeps; the recovery that follows.
  task sleep_upset(int unsigned k, int unsigned p);
    longint      cyc;
    int unsigned rec_before;
    int unsigned waited;
    rec_before = rtrack[k].recoveries;
    mark_upset(k, triples, env.ctrl.cycle);
    upset_next_pc(member(k, 1), cyc);
    done_upsets++;
    sleep_upsets++;
    $display("[cycle %0d] upset of group %0d asleep in phase %0d", cyc, k, p);
    waited = 0;
    while (rtrack[k].recoveries == rec_before && waited < 3000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(rtrack[k].recoveries > rec_before, $sformatf(
               "group %0d: no recovery after the upset asleep in phase %0d", k, p));
  endtask

  // The group asleep in its WFI halted through the debug module (its main core's hart): every
  // member leaves its sleep and halts, and commits nothing while halted; one step (dcsr.step)
  // moves every member by the same single commit; the resume lets them run on (back into the
  // WFI loop, whose MSIP is not set yet).
  task debug_round(int unsigned m);
    bit     ok;
    longint r[MaxCores];
    dbg.halt(m, ok);
    if (!ok) return;
    for (int unsigned c = 0; c < n; c++) r[c] = env.mon[c].retired;
    repeat (100) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < n; c++) begin
      if (!grouped[c] || main_of[c] != m) continue;
      grpt.check(inj.core_out[c].debug_halted === 1'b1 && env.mon[c].retired == r[c], $sformatf(
                 "member %0d of the group of core %0d: halted %b, %0d commits while halted", c,
                 m, inj.core_out[c].debug_halted, env.mon[c].retired - r[c]));
    end
    dbg.reg_write(16'h07B0, DcsrHaltReq | 32'h4);
    dbg.resume(m, ok, 1'b1);
    repeat (8) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < n; c++) begin
      if (!grouped[c] || main_of[c] != m) continue;
      grpt.check(env.mon[c].retired == r[c] + 1 && inj.core_out[c].debug_halted === 1'b1,
                 $sformatf("member %0d: %0d commits in one step, halted %b", c,
                           env.mon[c].retired - r[c], inj.core_out[c].debug_halted));
    end
    dbg.reg_write(16'h07B0, DcsrHaltReq);
    dbg.resume(m, ok);
    debug_rounds++;
  endtask

  // The host's part for logical core c, its i-th: upsets of a sleeping group, its MSIP, its
  // descriptor.
  task serve(int unsigned c, int unsigned i);
    logic [ 1:0] resp;
    logic [63:0] d;
    bit          aborted;
    bit          is_group;
    is_group = grouped[c];
    if (is_group && ls_upset) begin
      wait_asleep(c, 0);
      sleep_upset(c, 0);
    end
    wait_asleep(c, 1);
    if (is_group && ls_upset) begin
      sleep_upset(c, 1);
      wait_asleep(c, 1);
    end
    if (is_group && ls_debug) begin
      debug_round(c);
      wait_asleep(c, 1);
    end
    env.host.write32(cfg.slv_reg(dl_pkg::PageEvent, 12'h210 + 12'(32 * c)), 32'h1, resp);
    grpt.check(resp === 2'b00, $sformatf("MSIP[%0d] write: response %0d", c, resp));
    wait_asleep(c, 2);
    if (is_group && ls_upset) begin
      sleep_upset(c, 2);
      wait_asleep(c, 2);
    end
    d[31:0]  = 32'hA000_0000 + (32'(c) << 16);
    d[63:32] = 32'hD000_0000 + (32'(c) << 16);
    env.host.write(64'(dl_pkg::SlvPeriphOffset) + 64'({dl_pkg::PageWqPush, 12'(512 * i)}), 3, d,
                   resp, aborted);
    grpt.check(resp === 2'b00 && !aborted, $sformatf("push into queue %0d: response %0d", i,
                                                     resp));
  endtask

  virtual task body();
    logic [ 1:0] resp;
    logic [31:0] value;
    logic [ 7:0] lmask;
    int unsigned served;
    fork
      model_run();
      watch();
    join_none
    if (ls_debug) dbg.start();
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    lmask = '0;
    foreach (logical[i]) lmask[logical[i]] = 1'b1;
    grpt.check(logical.size() <= cfg.cfg.NumQueues, $sformatf(
               "%0d logical cores for %0d queues", logical.size(), cfg.cfg.NumQueues));
    for (int unsigned c = 0; c < n; c++) begin
      int unsigned p;
      p = main_of[c];
      env.skip_range(c, env.prog_symbol(p, "tb_ls_unit"), env.prog_symbol(p, "tb_ls_unit_end"));
      ph_lo[c][0] = env.prog_symbol(p, "tb_ls_bar");
      ph_hi[c][0] = env.prog_symbol(p, "tb_ls_wfi");
      ph_lo[c][1] = ph_hi[c][0];
      ph_hi[c][1] = env.prog_symbol(p, "tb_ls_pop");
      ph_lo[c][2] = ph_hi[c][1];
      ph_hi[c][2] = env.prog_symbol(p, "tb_ls_unit_end");
    end
    // the phase words (written by the cores outside Spike's trace): zero, then forgotten by the
    // host scoreboard's model
    for (int unsigned c = 0; c < n; c++) begin
      env.host.write32(cfg.slv_spm(cfg.spm_shared() + 32'h40 + 32'(32'h40 * c)), 32'h0, resp);
    end
    repeat (2) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < n; c++) begin
      for (int b = 0; b < 4; b++) begin
        dl_cluster_model_spm_forget(env.host_sb.model, env.host_sb.spm_offset(
                                    cfg.spm_shared() + 32'h40 + 32'(32'h40 * c)) + b);
      end
    end
    env.host.write32(cfg.slv_reg(dl_pkg::PageEvent, 12'h100), 32'(lmask), resp);
    grpt.check(resp === 2'b00, $sformatf("BAR_MASK[0] write: response %0d", resp));
    foreach (logical[i]) begin
      env.host.write32(cfg.slv_reg(dl_pkg::PageWq, 12'h100 + 12'(32 * i)),
                       32'h1 | (32'h1 << 4) | (32'h1 << 8) | (32'(1 << logical[i]) << 16), resp);
      grpt.check(resp === 2'b00, $sformatf("QCFG[%0d] write: response %0d", i, resp));
    end
    set_modes();
    env.boot();
    if (ls_debug) dbg.activate();
    watching = 1'b1;
    served   = 0;
    foreach (logical[i]) begin
      automatic int unsigned cc = logical[i];
      automatic int unsigned ii = i;
      fork
        begin
          serve(cc, ii);
          served++;
        end
      join_none
    end
    wait (served == logical.size());
    wait_ends();
    end_run();
    watching = 1'b0;
    for (int unsigned c = 0; c < n; c++) begin
      for (int unsigned p = 0; p < NumPhases; p++) begin
        // the barrier's last arrival completes it without sleeping: only the group, which
        // arrives first, must have slept there
        if (p == 0 && !grouped[c]) continue;
        grpt.check(asleep[c][p] > 0 && wakes[c][p] > 0, $sformatf(
                   "core %0d in phase %0d: %0d cycles asleep, %0d wakes", c, p, asleep[c][p],
                   wakes[c][p]));
        if (helper[c]) begin
          grpt.check(asleep[c][p] == asleep[main_of[c]][p], $sformatf(
                     "helper %0d slept %0d cycles in phase %0d, its main core %0d", c,
                     asleep[c][p], p, asleep[main_of[c]][p]));
        end
      end
      $display("core %0d asleep: barrier %0d cycles (%0d wakes), WFI %0d (%0d), pop %0d (%0d)", c,
               asleep[c][0], wakes[c][0], asleep[c][1], wakes[c][1], asleep[c][2], wakes[c][2]);
    end
    $display("ls_sleep: %0d upsets asleep, %0d releases checked", sleep_upsets, releases);
    if (ls_debug) grpt.check(debug_rounds == 1, "the halt of the sleeping group did not run");
    if (ls_upset) begin
      grpt.check(sleep_upsets == 3 && releases == sleep_upsets, $sformatf(
                 "%0d upsets asleep, %0d releases", sleep_upsets, releases));
    end
    foreach (logical[i]) begin
      env.host.read32(cfg.slv_reg(dl_pkg::PageWq, 12'h108 + 12'(32 * i)), value, resp);
      grpt.check(resp === 2'b00 && value[15:0] === 16'd0, $sformatf(
                 "QSTATUS[%0d] %h at the end", i, value));
    end
    env.host.read32(cfg.slv_reg(dl_pkg::PageEvent, 12'h104), value, resp);
    grpt.check(resp === 2'b00 && value === 32'h0, $sformatf("BAR_ARRIVED[0] %h at the end", value));
    check_recovery_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
