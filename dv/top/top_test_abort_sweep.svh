// top_test_abort_sweep: the abort of a split-lock entry of triple 0 swept over the entry's last
// cycles (redundancy unit document, Mode requests cases 6, 7 and 10, Split-lock, Abort and Exit;
// rapid recovery document, Backup set and the replay log's assertions). Flow-offload, cores 0,
// 2 and 4 started with top_exit_abort.S (sw/boot.S, sw/split_lock.S; no Spike trace): core 0
// enters triple 0 with dl_split_enter while cores 2 and 4 run their threads. Every point starts
// from a cluster reset; the host writes TRIPLE_MODE[0] = 0 a given number of cycles after the
// page accepts core 0's EN = 1 (the entry's start). The first point aborts nothing (its entry
// locks, the section runs, the group exits); it finds the host write's latency, the lock cycle
// (the cycle before every member is held) and the release of the lock sequence, and prints the
// window: acceptance from +ab_before cycles (default 8) before the lock to +ab_after cycles
// (default 20) after the release, through the group's read of its mode register in
// dl_split_enter. The sweep then runs points until the acceptance has fallen on every cycle of
// the window: each point aims at the first cycle not yet hit that the write's latency for its
// issue cycle's phase of the fabric clock (learnt from every point) can reach, +ab_retries
// points at most beyond the window's cycles.
// Per point: 40 cycles after the write the host sets core 0's MSIP (an aborted entry leaves the
// main core asleep until an enabled interrupt: it has mie.MSIE with mstatus.MIE = 0); every
// core's exit value pass (each helper's kept registers through its save, its clear and its
// reload); then by the cycle of the acceptance:
// * before the lock (case 6, the entry aborted): no lock, the main core never held or cleared,
//   each helper cleared at most once, TRIPLE_MODE[0] ABORTED alone, core 0's outcome 2 (its
//   dl_split_enter returned 1);
// * from the lock to the release (case 7, the exit pending): the main core cleared once (the
//   lock sequence), the exit applied at the release, outcome 2;
// * after the release (case 10 by the host): outcome 2 if the group read its mode register
//   after the exit, or 1 (the section ran, core 0's own dl_split_exit then a case 11);
// and in every case the host's write accepted once, every clear with the hold, TRIPLE_MODE[0]
// 0 (but ABORTED), GROUP_STATUS 0, SPLIT_STATUS 0, the members' SP registers 0, the fault log
// empty and no fault output. The test fails unless each of the three cases occurred. It prints
// the points run and the processor time used.
class top_test_abort_sweep extends top_group_base;
  localparam int unsigned PointCycles = 20000;
  localparam logic [11:0] HmrSplitStatus = 12'h060;
  localparam logic [11:0] HmrSp0 = 12'h080;
  localparam logic [31:0] AbWords = 32'h100;
  localparam logic [31:0] AbOutcomeOff = 32'h1C;
  localparam logic [31:0] ModeAborted = 32'h0000_0200;
  // event page: MSIP of logical core 0 (its block at 0x200)
  localparam logic [11:0] EvMsip0 = 12'h210;

  int unsigned     ab_before;
  int unsigned     ab_after;
  int unsigned     ab_retries;
  logic     [ 7:0] members;
  // the point in progress (reset by start_point)
  bit              point_on;
  longint          t_ent;
  longint          t_acc;
  int unsigned     n_acc;
  longint          acc_cycles   [$];
  longint          t_held;
  longint          t_rel;
  longint          clears       [MaxCores] [$];
  longint          holds_main;
  // the sweep's results
  int unsigned     points;
  int unsigned     aborted_points;
  int unsigned     pending_points;
  int unsigned     after_points;
  int unsigned     entered_points;
  longint          last_abort;
  bit              offset_hit   [longint];
  longint          want         [$];
  longint          aim;
  longint          lat          [4];
  longint          lat_min;
  // offsets at which the host's write, already due at the page, could not be accepted: the page
  // held another request or kept its ready low
  bit              blocked      [longint];
  longint          issued_now;
  bit              host_seen;

  function new(top_cfg cfg);
    super.new(cfg);
    ab_before  = 8;
    ab_after   = 20;
    ab_retries = 24;
    void'($value$plusargs("ab_before=%d", ab_before));
    void'($value$plusargs("ab_after=%d", ab_after));
    void'($value$plusargs("ab_retries=%d", ab_retries));
    members        = triple_mask(0);
    point_on       = 1'b0;
    points         = 0;
    aborted_points = 0;
    pending_points = 0;
    after_points   = 0;
    entered_points = 0;
    last_abort     = -1;
  endfunction

  // Just after each rising edge: the page's acceptance of core 0's EN = 1 and of the host's
  // EN = 0, the members' holds and clears, the accesses that leave each slot.
  task watch_cycle();
    forever begin
      bit all_held;
      @(posedge env.ctrl.clk_core_i);
      #0.2;
      if (!point_on || env.in_reset || env.ctrl.rst_n !== 1'b1) continue;
      if (issued_now >= 0 && !host_seen && t_ent >= 0 &&
          env.ctrl.cycle >= issued_now + lat_min && inj.hmr_reg_valid === 1'b1 &&
          !(inj.hmr_reg_ready === 1'b1 && inj.hmr_reg_we === 1'b1 &&
            inj.hmr_reg_offset === HmrTripleMode0 && inj.hmr_reg_be[0] === 1'b1 &&
            inj.hmr_reg_wdata[0] === 1'b0)) begin
        blocked[env.ctrl.cycle - t_ent] = 1'b1;
      end
      if (inj.hmr_reg_valid === 1'b1 && inj.hmr_reg_ready === 1'b1 && inj.hmr_reg_we === 1'b1 &&
          inj.hmr_reg_offset === HmrTripleMode0 && inj.hmr_reg_be[0] === 1'b1) begin
        if (issued_now >= 0 && inj.hmr_reg_wdata[0] === 1'b0) host_seen = 1'b1;
        if (inj.hmr_reg_wdata[0] === 1'b1 && t_ent < 0) t_ent = env.ctrl.cycle;
        if (inj.hmr_reg_wdata[0] === 1'b0 && t_ent >= 0) begin
          acc_cycles.push_back(env.ctrl.cycle);
          $display("%s", $sformatf({"[cycle %0d] point %0d: TRIPLE_MODE[0] EN = 0 accepted, %0d ",
                                    "cycles after the entry's start"}, env.ctrl.cycle, points,
                                   env.ctrl.cycle - t_ent));
        end
      end
      all_held = 1'b1;
      for (int unsigned c = 0; c < n; c++) begin
        if (!members[c]) continue;
        if (inj.core_hold[c] !== 1'b1) all_held = 1'b0;
        if (inj.core_clear[c] === 1'b1) begin
          clears[c].push_back(env.ctrl.cycle);
          if (inj.core_hold[c] !== 1'b1) begin
            grpt.error($sformatf("cycle %0d: core %0d cleared without the hold", env.ctrl.cycle,
                                 c));
          end
        end
      end
      if (t_ent >= 0 && inj.core_hold[0] === 1'b1) holds_main++;
      if (t_ent >= 0 && all_held && t_held < 0) t_held = env.ctrl.cycle;
      if (t_held >= 0 && t_rel < 0 && inj.group_release[0] === 1'b1) t_rel = env.ctrl.cycle;
      #0.1;
      count_accesses();
    end
  endtask

  function void start_point();
    t_ent      = -1;
    t_acc      = -1;
    n_acc      = 0;
    acc_cycles.delete();
    t_held     = -1;
    t_rel      = -1;
    holds_main = 0;
    issued_now = -1;
    host_seen  = 1'b0;
    for (int unsigned c = 0; c < MaxCores; c++) begin
      clears[c].delete();
      acc_left[c]    = 0;
      acc_pending[c] = 0;
    end
  endfunction

  function bit all_done();
    for (int unsigned c = 0; c < n; c++) if (members[c] && !env.mon[c].done) return 1'b0;
    return 1'b1;
  endfunction

  // One point: reset, the flag words zeroed, the triple's cores started; the host's EN = 0
  // delay cycles after the entry's start (delay < 0: after every core has ended, when nothing
  // is active or pending: case 11). Returns the cycles of the entry's start, of the host's
  // write call and of its acceptance.
  task run_point(bit sweep, output longint entered, output longint issued,
                 output longint accepted, input int unsigned pad = 0);
    longint      limit;
    longint      delay;
    logic [ 1:0] resp;
    logic [63:0] zeros [$];
    logic [ 7:0] strb  [$];
    bit          aborted;
    point_on = 1'b0;
    // pad core cycles more between points: another phase of the fabric clock
    repeat (pad) @(posedge env.ctrl.clk_core_i);
    env.reset_cluster(10);
    foreach (env.mon[c]) env.mon[c].restart();
    start_point();
    point_on = 1'b1;
    points++;
    // the programs' flag words start at 0; the host scoreboard's model forgets what the cores
    // write there (no Spike trace tells it)
    for (int unsigned c = 0; c < n; c++) begin
      if (!members[c]) continue;
      // the eight words from +0x100 in one burst
      zeros.delete();
      strb.delete();
      repeat (4) begin
        zeros.push_back('0);
        strb.push_back(8'hff);
      end
      env.host.write_burst(cfg.slv_spm(cfg.spm_own(c) + AbWords), 3, 3, zeros, strb, resp,
                           aborted);
      grpt.check(resp === 2'b00 && !aborted, $sformatf("flag words of core %0d: response %0d",
                                                       c, resp));
    end
    repeat (2) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < n; c++) begin
      int flags;
      if (!members[c]) continue;
      flags = env.host_sb.spm_offset(cfg.spm_own(c) + AbWords);
      for (int unsigned b = 0; b < 8 * 4; b++) begin
        dl_cluster_model_spm_forget(env.host_sb.model, flags + int'(b));
      end
    end
    host_write(dl_pkg::PageClusterCtrl, env.RegFabUpper, 32'h1);
    for (int unsigned c = 0; c < n; c++) begin
      if (members[c]) host_write(dl_pkg::PageClusterCtrl, env.RegBootAddr0 + 12'(4 * c),
                                 cfg.fab_base(c));
    end
    host_write(dl_pkg::PageClusterCtrl, env.RegFetchEn, 32'(members));
    limit = env.ctrl.cycle + PointCycles;
    while (t_ent < 0 && env.ctrl.cycle < limit) @(posedge env.ctrl.clk_core_i);
    entered = t_ent;
    grpt.check(t_ent >= 0, $sformatf("point %0d: core 0's entry never started", points));
    issued = -1;
    if (sweep && t_ent >= 0) begin
      delay = pick_delay(t_ent);
      while (env.ctrl.cycle < t_ent + delay) @(posedge env.ctrl.clk_core_i);
      issued     = env.ctrl.cycle;
      issued_now = issued;
      hmr_write(HmrTripleMode0, 32'h0);
      repeat (40) @(posedge env.ctrl.clk_core_i);
      host_write(dl_pkg::PageEvent, EvMsip0, 32'h1);
    end
    while (!all_done() && env.ctrl.cycle < limit) @(posedge env.ctrl.clk_core_i);
    grpt.check(all_done(), $sformatf("point %0d: not every core reached its exit", points));
    if (!sweep) begin
      issued = env.ctrl.cycle;
      hmr_write(HmrTripleMode0, 32'h0);
    end
    repeat (20) @(posedge env.ctrl.clk_core_i);
    // the host's write: the first EN = 0 accepted after its call (the first point's main core
    // writes one of its own, with dl_split_exit, before)
    n_acc = 0;
    foreach (acc_cycles[i]) begin
      if (issued >= 0 && acc_cycles[i] >= issued) begin
        if (t_acc < 0) t_acc = acc_cycles[i];
        n_acc++;
      end
    end
    accepted = t_acc;
    if (issued >= 0 && accepted >= issued) begin
      lat[issued % 4] = accepted - issued;
      if (accepted - issued < lat_min) lat_min = accepted - issued;
    end
    check_point(!sweep);
  endtask

  // The delay after the entry's start (cycle base) at which to call the host's write, so that
  // its acceptance lands on the first offset of the window not yet hit that the write's latency
  // by the issue cycle's phase (lat, cycle mod 4: learnt from every point) can reach from this
  // point's phase; aim is that offset.
  function longint pick_delay(longint base);
    foreach (want[i]) begin
      if (blocked.exists(want[i])) continue;
      for (longint d = want[i] - 12; d <= want[i]; d++) begin
        if (d > 0 && d + lat[(base + d) % 4] == want[i]) begin
          aim = want[i];
          return d;
        end
      end
    end
    foreach (want[i]) begin
      if (blocked.exists(want[i])) continue;
      aim = want[i];
      return want[i] - lat[(base + want[i]) % 4];
    end
    aim = want[0];
    return want[0] - lat[(base + want[0]) % 4];
  endfunction

  // Offsets of the window not yet hit and not seen busy (a cycle the page was seen busy in,
  // while the write waited, is not aimed at again).
  function int unsigned open_left();
    int unsigned k;
    k = 0;
    foreach (want[i]) if (!blocked.exists(want[i])) k++;
    return k;
  endfunction

  task check_point(bit first);
    logic [31:0] value;
    logic [ 1:0] resp;
    bit          locked;
    string       p;
    p = $sformatf("point %0d", points);
    for (int unsigned c = 0; c < n; c++) begin
      if (!members[c]) continue;
      grpt.check(env.mon[c].exit_value == 32'h1, $sformatf("%s: core %0d exit value %h, expected 1",
                                                           p, c, env.mon[c].exit_value));
    end
    locked = t_held >= 0;
    env.host.read32(cfg.slv_spm(cfg.spm_own(0) + AbWords + AbOutcomeOff), value, resp);
    grpt.check(resp === 2'b00, $sformatf("%s: outcome word read: response %0d", p, resp));
    if (first) begin
      // no abort: the entry locked, the section ran, dl_split_enter returned 0; the main core's
      // dl_split_exit, then the host's write (case 11)
      grpt.check(locked && t_rel >= 0 && value === 32'd1, $sformatf(
                 "%s: locked %0d, released %0d, outcome %0d: an entry and the section expected",
                 p, locked, t_rel >= 0, value));
      grpt.check(n_acc == 1 && acc_cycles.size() == 2, $sformatf(
                 "%s: the host's EN = 0 accepted %0d times, %0d EN = 0 writes in all", p, n_acc,
                 acc_cycles.size()));
      hmr_expect($sformatf("%s: TRIPLE_MODE[0]", p), HmrTripleMode0, 32'h0);
    end else begin
      // the main core's own dl_split_exit only where it entered (outcome 1)
      grpt.check(n_acc == acc_cycles.size() && n_acc == (value === 32'd1 ? 2 : 1) && t_acc >= 0,
                 $sformatf({"%s: %0d EN = 0 writes accepted from the host's call on, %0d in ",
                            "all, outcome %0d"}, p, n_acc, acc_cycles.size(), value));
      if (!locked) begin
        aborted_points++;
        if (t_acc - t_ent > last_abort) last_abort = t_acc - t_ent;
        grpt.check(value === 32'd2, $sformatf("%s: aborted entry, outcome %0d, expected 2", p,
                                              value));
        grpt.check(clears[0].size() == 0 && holds_main == 0, $sformatf(
                   "%s: main core of the aborted entry cleared in %0d cycles, held in %0d", p,
                   clears[0].size(), holds_main));
        for (int unsigned m = 1; m < 3; m++) begin
          int unsigned c;
          c = triple_member(0, m);
          grpt.check(clears[c].size() <= 1, $sformatf(
                     "%s: helper %0d of the aborted entry cleared in %0d cycles", p, c,
                     clears[c].size()));
        end
        hmr_expect($sformatf("%s: TRIPLE_MODE[0] after the abort", p), HmrTripleMode0,
                   ModeAborted);
      end else begin
        grpt.check(t_acc >= t_held - 1 && t_rel >= 0, $sformatf(
                   {"%s: the entry locked (members held from cycle %0d, released %0d) ",
                    "after the abort in %0d"}, p, t_held, t_rel, t_acc));
        grpt.check(clears[0].size() == 1, $sformatf(
                   "%s: main core cleared in %0d cycles, once (the lock sequence) expected", p,
                   clears[0].size()));
        if (t_rel >= 0 && t_acc <= t_rel) begin
          pending_points++;
          grpt.check(value === 32'd2, $sformatf(
                     "%s: EN = 0 in the lock sequence, outcome %0d, expected 2", p, value));
        end else begin
          after_points++;
          if (value === 32'd1) entered_points++;
          grpt.check(value === 32'd1 || value === 32'd2, $sformatf(
                     "%s: EN = 0 after the release, outcome %0d, expected 1 or 2", p, value));
        end
        hmr_expect($sformatf("%s: TRIPLE_MODE[0] after the exit", p), HmrTripleMode0, 32'h0);
      end
    end
    hmr_expect($sformatf("%s: GROUP_STATUS", p), HmrGroupStatus, 32'h0);
    hmr_expect($sformatf("%s: SPLIT_STATUS", p), HmrSplitStatus, 32'h0);
    for (int unsigned c = 0; c < n; c++) begin
      if (members[c]) hmr_expect($sformatf("%s: SP[%0d]", p, c), HmrSp0 + 12'(4 * c), 32'h0);
    end
    hmr_expect($sformatf("%s: FAULT_STATUS", p), HmrFaultStatus, 32'h0);
    hmr_expect($sformatf("%s: FAULT_OUT", p), HmrFaultOut, 32'h0);
  endtask

  function void record(longint entered, longint accepted, longint aimed);
    longint off;
    if (accepted < 0 || entered < 0) return;
    off = accepted - entered;
    offset_hit[off] = 1'b1;
    foreach (want[i]) begin
      if (want[i] == off) begin
        want.delete(i);
        break;
      end
    end
    $display("point %0d: aimed at %0d, EN = 0 accepted %0d cycles after the entry's start, %s",
             points, aimed, off, t_held >= 0 ? $sformatf(
             "locked (members held from %0d, released in %0d)", t_held - entered,
             t_rel - entered) : "aborted");
  endfunction

  virtual task body();
    longint      entered;
    longint      issued;
    longint      accepted;
    longint      latency;
    longint      lock_off;
    longint      rel_off;
    longint      lo;
    longint      hi;
    int unsigned retries;
    int unsigned unreachable;
    for (int unsigned c = 0; c < n; c++) env.mon[c].sb.enabled = 1'b0;
    fork
      watch_cycle();
    join_none
    // the first point: no abort; the lock, the release and the write's latency
    run_point(1'b0, entered, issued, accepted);
    latency  = accepted - issued;
    lock_off = t_held - 1 - entered;
    rel_off  = t_rel - entered;
    grpt.check(t_held >= 0 && t_rel >= 0 && latency > 0, $sformatf(
               "first point: lock (members held from %0d) or release (%0d) not seen, latency %0d",
               t_held, t_rel, latency));
    if (t_held < 0 || t_rel < 0 || latency <= 0) begin
      finish();
      return;
    end
    lo = lock_off - longint'(ab_before);
    hi = rel_off + longint'(ab_after);
    $display("%s", $sformatf({"abort window: acceptance %0d .. %0d cycles after the entry's ",
                              "start (the first point: the lock in cycle %0d, the release in ",
                              "%0d; the host's write is accepted %0d cycles after its call)"},
                             lo, hi, lock_off, rel_off, latency));
    print_cpu("abort_sweep after the first point");
    // the sweep: points until every cycle of the window has had the acceptance, at most
    // +ab_retries more than the window's cycles
    foreach (lat[i]) lat[i] = latency;
    lat_min = latency;
    for (longint a = lo; a <= hi; a++) want.push_back(a);
    retries = 0;
    while (open_left() > 0 && retries < ab_retries + 32'(hi - lo + 1)) begin
      run_point(1'b1, entered, issued, accepted, retries % 4);
      record(entered, accepted, aim);
      retries++;
    end
    for (longint a = lo; a <= hi; a++) if (offset_hit.exists(a)) retries--;
    // a cycle in which the page could not take the write (another requester's access, its
    // ready low) is covered by the points in which the write waited through it
    unreachable = 0;
    for (longint a = lo; a <= hi; a++) begin
      if (!offset_hit.exists(a) && blocked.exists(a)) begin
        unreachable++;
        $display("abort window: cycle %0d not hit, the page busy there while the write waited", a);
        continue;
      end
      grpt.check(offset_hit.exists(a), $sformatf(
                 "no point accepted EN = 0 %0d cycles after the entry's start", a));
    end
    grpt.check(aborted_points > 0 && pending_points > 0 && after_points > 0, $sformatf(
               "%0d aborted, %0d pending and %0d later points: the window misses a case",
               aborted_points, pending_points, after_points));
    $display("%s", $sformatf({"abort_sweep: %0d points: the first, %0d that each hit a new ",
                              "cycle of the window of %0d, %0d that hit one already hit; %0d ",
                              "aborted (the latest %0d cycles after the entry's start), %0d in ",
                              "the lock sequence, %0d after the release (%0d of them after the ",
                              "group read ACTIVE); %0d cycles of the window not hit, the page ",
                              "busy there"}, points,
                             points - 1 - retries, hi - lo + 1, retries, aborted_points,
                             last_abort, pending_points, after_points, entered_points,
                             unreachable));
    print_cpu("abort_sweep");
    finish();
  endtask
endclass
