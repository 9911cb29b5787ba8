// top_test_exit_sweep: the exit of a running triple swept over the cycles of its loop's memory
// instructions (redundancy unit document, Mode requests case 10 and Split-lock, Exit; rapid
// recovery document, Backup set: no report of a helper's own reaches its set, an entry is
// retired exactly by the report that carries its instruction's commit, and the replay log's
// assertions). Flow-offload: core 2, a helper of triple 0 (cores 0, 2, 4), is also the main core
// of group slot 2. Every point starts from a cluster reset: BOOT_ADDR[0], [2] and [4] = core 0's
// build of top_exit_loop.S, TRIPLE_MODE[0] = 1 before any core starts (case 3), FETCH_EN = the
// triple's cores (a helper boots at the exit only with its own fetch enable set: unit
// interfaces, Core), then the host writes TRIPLE_MODE[0] = 0 (case 10) a given number of core
// cycles after core 0's first commit. The first point writes it only after core 0 has ended: it
// finds the write's latency (host call to the page's acceptance) and the cycles of the loop's
// memory commits, and prints the window, the memory commits of iterations +ex_iter ..
// +ex_iter + +ex_span - 1 with one cycle on either side (defaults 1 and 3: the first iteration,
// with cold fetches, and two warm ones; +ex_span=16 takes the whole loop, about 420 cycles).
// The sweep then runs points until the acceptance has fallen on every cycle of the window: each
// point aims at the first cycle not yet hit that the write's latency for its issue cycle's
// phase of the fabric clock (learnt from every point) can reach, +ex_retries points at most
// beyond the window's cycles.
// Per point: the exit accepted once; core 0 goes on without a hold or a clear, finishes the loop
// and its program (exit value pass, every commit equal to Spike's from its first, the accesses
// its slot sent equal to Spike's memory instructions: none performed twice or lost); the
// scratchpad word, the AMO word and the fabric word equal the program's final values; each
// helper cleared exactly once, with the hold, in the cycle after the acceptance, its first fetch
// after it at its boot address and its commits reaching tb_ex_park (its own hart ID);
// TRIPLE_MODE[0] 0, GROUP_STATUS 0 (independent), the fault log empty, no fault output. The
// test counts the points whose acceptance cycle held a commit of each of the loop's four memory
// instructions (the cycle before the exit takes effect) and fails if one of them was never hit.
// It prints the points run and the processor time used.
class top_test_exit_sweep extends top_group_base;
  // top_exit_loop.S's constants
  localparam int unsigned ExIters = 16;
  localparam logic [31:0] ExStep = 32'd7;
  localparam logic [31:0] ExAmoInc = 32'h101;
  localparam logic [31:0] ExWordOff = 32'h100;
  localparam logic [31:0] ExAmoOff = 32'h104;
  localparam logic [31:0] ExFabOff = 32'h40;
  localparam int unsigned Kinds = 4;
  localparam int unsigned PointCycles = 20000;
  localparam logic [11:0] HmrSplitStatus = 12'h060;

  int unsigned     ex_iter;
  int unsigned     ex_span;
  int unsigned     ex_retries;
  logic     [ 7:0] members;
  logic     [31:0] boot_pc;
  logic     [31:0] kind_pc      [Kinds];
  string           kind_name    [Kinds];
  logic     [31:0] park_pc;
  logic     [31:0] fab_word;
  // the point in progress (reset by start_point)
  bit              point_on;
  longint          t_first;
  longint          t_acc;
  int unsigned     n_acc;
  longint          clears       [MaxCores] [$];
  longint          holds_main;
  bit              fetch_seen   [MaxCores];
  logic     [31:0] fetch_addr   [MaxCores];
  longint          park_cycle   [MaxCores];
  longint          commit_cyc   [$];
  logic     [31:0] commit_pc    [$];
  // the sweep's results
  int unsigned     points;
  int unsigned     kind_hits    [Kinds];
  bit              offset_hit   [longint];
  longint          want         [$];
  longint          aim;
  longint          lat          [4];

  function new(top_cfg cfg);
    super.new(cfg);
    ex_iter    = 1;
    ex_span    = 3;
    ex_retries = 40;
    void'($value$plusargs("ex_iter=%d", ex_iter));
    void'($value$plusargs("ex_span=%d", ex_span));
    void'($value$plusargs("ex_retries=%d", ex_retries));
    members   = triple_mask(0);
    point_on  = 1'b0;
    points    = 0;
    kind_name = '{"lw", "sw", "amoadd.w", "uncached sw"};
    foreach (kind_hits[k]) kind_hits[k] = 0;
  endfunction

  function int kind_of(logic [31:0] pc);
    for (int k = 0; k < Kinds; k++) if (pc == kind_pc[k]) return k;
    return -1;
  endfunction

  // Commits of the triple's cores; core 0's with their cycles, a helper's after the exit.
  task watch_trace(int unsigned c);
    forever begin
      @(negedge top_vifs::trace[c].clk_i);
      if (!point_on || env.in_reset || env.ctrl.rst_n !== 1'b1) continue;
      for (int s = 0; s < 2; s++) begin
        logic [31:0] pc;
        if (top_vifs::trace[c].trace[s].valid !== 1'b1) continue;
        pc = top_vifs::trace[c].trace[s].pc;
        if (c == 0) begin
          if (t_first < 0) t_first = env.ctrl.cycle;
          commit_cyc.push_back(env.ctrl.cycle);
          commit_pc.push_back(pc);
          if (env.ctrl.cycle == t_acc) begin
            $display("[cycle %0d] point %0d: core 0 commits %h (%s) in the acceptance cycle",
                     env.ctrl.cycle, points, pc, kind_of(pc) >= 0 ? kind_name[kind_of(pc)] :
                     top_core_monitor::is_mem_insn(top_vifs::trace[c].trace[s].insn) ?
                     "a memory instruction outside the loop" : "no memory instruction");
          end
        end else if (t_acc >= 0 && env.ctrl.cycle > t_acc && park_cycle[c] < 0 &&
                     pc == park_pc) begin
          park_cycle[c] = env.ctrl.cycle;
        end
      end
    end
  endtask

  // Just after each rising edge: the page's acceptance of the exit, the members' clears and
  // holds, the helpers' first fetch after the exit, the accesses that leave each slot.
  task watch_cycle();
    forever begin
      @(posedge env.ctrl.clk_core_i);
      #0.2;
      if (!point_on || env.in_reset || env.ctrl.rst_n !== 1'b1) continue;
      if (inj.hmr_reg_valid === 1'b1 && inj.hmr_reg_ready === 1'b1 && inj.hmr_reg_we === 1'b1 &&
          inj.hmr_reg_offset === HmrTripleMode0 && inj.hmr_reg_be[0] === 1'b1 &&
          inj.hmr_reg_wdata[0] === 1'b0) begin
        n_acc++;
        if (t_acc < 0) t_acc = env.ctrl.cycle;
        $display("%s", $sformatf({"[cycle %0d] point %0d: TRIPLE_MODE[0] EN = 0 accepted, %0d ",
                                  "cycles after core 0's first commit"}, env.ctrl.cycle, points,
                                 env.ctrl.cycle - t_first));
      end
      for (int unsigned c = 0; c < n; c++) begin
        if (!members[c]) continue;
        if (inj.core_clear[c] === 1'b1) clears[c].push_back(env.ctrl.cycle);
        if (c != 0) begin
          if (inj.core_clear[c] === 1'b1 && inj.core_hold[c] !== 1'b1) begin
            grpt.error($sformatf("cycle %0d: core %0d cleared without the hold", env.ctrl.cycle,
                                 c));
          end
          if (t_acc >= 0 && env.ctrl.cycle > t_acc + 1 && !fetch_seen[c] &&
              inj.slot_out[c].fetch_req_valid === 1'b1) begin
            fetch_seen[c] = 1'b1;
            fetch_addr[c] = inj.slot_out[c].fetch_req.addr;
          end
        end else if (t_first >= 0 && inj.core_hold[0] === 1'b1) begin
          holds_main++;
        end
      end
      #0.1;
      count_accesses();
    end
  endtask

  function void start_point();
    t_first    = -1;
    t_acc      = -1;
    n_acc      = 0;
    holds_main = 0;
    commit_cyc.delete();
    commit_pc.delete();
    for (int unsigned c = 0; c < MaxCores; c++) begin
      clears[c].delete();
      fetch_seen[c]  = 1'b0;
      fetch_addr[c]  = '0;
      park_cycle[c]  = -1;
      acc_left[c]    = 0;
      acc_pending[c] = 0;
    end
  endfunction

  // One point: reset, the triple formed before startup and started, the exit written delay
  // cycles after core 0's first commit (delay < 0: after core 0's exit); returns the cycles of
  // core 0's first commit, of the host's write call and of the acceptance.
  task run_point(bit sweep, output longint first, output longint issued,
                 output longint accepted, input int unsigned pad = 0);
    longint delay;
    longint limit;
    logic [31:0] value;
    logic [ 1:0] resp;
    bit          parked;
    point_on = 1'b0;
    // pad core cycles more between points: another phase of the fabric clock (five of its
    // cycles to four core cycles) at the boot's writes
    repeat (pad) @(posedge env.ctrl.clk_core_i);
    env.reset_cluster(10);
    foreach (env.mon[c]) env.mon[c].restart();
    start_point();
    point_on = 1'b1;
    points++;
    // the fabric word starts at 0 in every point (the memory keeps the last point's value)
    for (int b = 0; b < 4; b++) env.mem.image.write_byte(64'(fab_word + 32'(b)), 8'h00);
    host_write(dl_pkg::PageClusterCtrl, env.RegFabUpper, 32'h1);
    for (int unsigned m = 0; m < 3; m++) begin
      host_write(dl_pkg::PageClusterCtrl, env.RegBootAddr0 + 12'(4 * triple_member(0, m)),
                 boot_pc);
    end
    hmr_write(HmrTripleMode0, 32'h1);
    host_write(dl_pkg::PageClusterCtrl, env.RegFetchEn, 32'(members));
    limit = env.ctrl.cycle + PointCycles;
    while (t_first < 0 && env.ctrl.cycle < limit) @(posedge env.ctrl.clk_core_i);
    first = t_first;
    grpt.check(t_first >= 0, "core 0 never committed");
    issued = -1;
    if (sweep && t_first >= 0) begin
      delay = pick_delay(t_first);
      while (env.ctrl.cycle < t_first + delay) @(posedge env.ctrl.clk_core_i);
      issued = env.ctrl.cycle;
      hmr_write(HmrTripleMode0, 32'h0);
    end
    while (!env.mon[0].done && env.ctrl.cycle < limit) @(posedge env.ctrl.clk_core_i);
    grpt.check(env.mon[0].done, $sformatf("point %0d: core 0 did not reach its exit", points));
    if (!sweep) begin
      issued = env.ctrl.cycle;
      hmr_write(HmrTripleMode0, 32'h0);
    end
    // the helpers boot and park
    parked = 1'b0;
    while (!parked && env.ctrl.cycle < limit) begin
      @(posedge env.ctrl.clk_core_i);
      parked = t_acc >= 0;
      for (int unsigned m = 1; m < 3; m++) parked &= park_cycle[triple_member(0, m)] >= 0;
    end
    repeat (20) @(posedge env.ctrl.clk_core_i);
    accepted = t_acc;
    if (issued >= 0 && accepted >= issued) lat[issued % 4] = accepted - issued;
    check_point();
  endtask

  // The delay after core 0's first commit (cycle base) at which to call the host's write, so
  // that its acceptance lands on the first offset of the window not yet hit that the write's
  // latency by the issue cycle's phase (lat, cycle mod 4: learnt from every point) can reach
  // from this point's phase; aim is that offset.
  function longint pick_delay(longint base);
    foreach (want[i]) begin
      for (longint d = want[i] - 12; d <= want[i]; d++) begin
        if (d > 0 && d + lat[(base + d) % 4] == want[i]) begin
          aim = want[i];
          return d;
        end
      end
    end
    aim = want[0];
    return want[0] - lat[(base + want[0]) % 4];
  endfunction

  task check_point();
    logic [31:0] value;
    logic [ 1:0] resp;
    logic [31:0] want_fab;
    string       p;
    p = $sformatf("point %0d", points);
    grpt.check(n_acc == 1 && t_acc >= 0, $sformatf("%s: the exit accepted %0d times", p, n_acc));
    // core 0: its program to the end, as Spike runs it, each access sent once
    grpt.check(env.mon[0].exit_value == 32'h1, $sformatf("%s: core 0 exit value %h, expected 1",
                                                         p, env.mon[0].exit_value));
    env.mon[0].sb.final_check();
    grpt.check(acc_left[0] == longint'(spike_accesses(env.mon[0].sb)), $sformatf(
               "%s: slot 0 sent %0d data accesses, Spike's run has %0d", p, acc_left[0],
               spike_accesses(env.mon[0].sb)));
    grpt.check(clears[0].size() == 0 && holds_main == 0, $sformatf(
               "%s: core 0 cleared in %0d cycles, held in %0d", p, clears[0].size(), holds_main));
    // the words the loop writes
    env.host.read32(cfg.slv_spm(cfg.spm_own(0) + ExWordOff), value, resp);
    grpt.check(resp === 2'b00 && value === 32'(ExIters) * ExStep, $sformatf(
               "%s: scratchpad word %h (response %0d), expected %h", p, value, resp,
               32'(ExIters) * ExStep));
    env.host.read32(cfg.slv_spm(cfg.spm_own(0) + ExAmoOff), value, resp);
    grpt.check(resp === 2'b00 && value === 32'(ExIters) * ExAmoInc, $sformatf(
               "%s: AMO word %h (response %0d), expected %h", p, value, resp,
               32'(ExIters) * ExAmoInc));
    want_fab = (32'(ExIters - 1) << 16) | (32'(ExIters) * ExStep);
    value    = '0;
    for (int b = 0; b < 4; b++) value[8*b+:8] = env.mem.image.read_byte(64'(fab_word + 32'(b)));
    grpt.check(value === want_fab, $sformatf("%s: fabric word %h, expected %h", p, value,
                                             want_fab));
    // the helpers: one clear with the hold in the cycle after the acceptance, then their boot
    for (int unsigned m = 1; m < 3; m++) begin
      int unsigned c;
      c = triple_member(0, m);
      grpt.check(clears[c].size() == 1 && clears[c][0] == t_acc + 1, $sformatf(
                 "%s: core %0d cleared in %0d cycles (first %0d), expected once in cycle %0d", p,
                 c, clears[c].size(), clears[c].size() > 0 ? clears[c][0] : -1, t_acc + 1));
      grpt.check(fetch_seen[c] && fetch_addr[c] === boot_pc, $sformatf(
                 "%s: core %0d first fetch after the exit seen %0d at %h, boot address %h", p, c,
                 fetch_seen[c], fetch_addr[c], boot_pc));
      grpt.check(park_cycle[c] >= 0, $sformatf("%s: core %0d never reached tb_ex_park", p, c));
    end
    // independent, nothing logged
    hmr_expect($sformatf("%s: TRIPLE_MODE[0]", p), HmrTripleMode0, 32'h0);
    hmr_expect($sformatf("%s: GROUP_STATUS", p), HmrGroupStatus, 32'h0);
    hmr_expect($sformatf("%s: SPLIT_STATUS", p), HmrSplitStatus, 32'h0);
    hmr_expect($sformatf("%s: FAULT_STATUS", p), HmrFaultStatus, 32'h0);
    hmr_expect($sformatf("%s: FAULT_OUT", p), HmrFaultOut, 32'h0);
  endtask

  // Core 0's commit of one of the loop's memory instructions in cycle cyc, or -1.
  function int kind_at(longint cyc);
    foreach (commit_cyc[i]) begin
      if (commit_cyc[i] == cyc && kind_of(commit_pc[i]) >= 0) return kind_of(commit_pc[i]);
    end
    return -1;
  endfunction

  virtual task body();
    longint      first;
    longint      issued;
    longint      accepted;
    longint      latency;
    longint      lo;
    longint      hi;
    longint      iter_lo;
    int unsigned iter;
    int unsigned retries;
    int          k;
    for (int unsigned c = 1; c < n; c++) env.mon[c].sb.enabled = 1'b0;
    boot_pc = cfg.fab_base(0);
    kind_pc[0] = env.prog_symbol(0, "tb_ex_lw");
    kind_pc[1] = env.prog_symbol(0, "tb_ex_sw");
    kind_pc[2] = env.prog_symbol(0, "tb_ex_amo");
    kind_pc[3] = env.prog_symbol(0, "tb_ex_fab");
    park_pc    = env.prog_symbol(0, "tb_ex_park");
    fab_word   = 32'h8000_8000 + ExFabOff;
    fork
      watch_cycle();
      watch_trace(0);
      watch_trace(triple_member(0, 1));
      watch_trace(triple_member(0, 2));
    join_none
    // the first point: the exit after core 0's end; the window from its loop's commits
    run_point(1'b0, first, issued, accepted);
    latency = accepted - issued;
    lo = -1;
    hi = -1;
    iter = 0;
    foreach (commit_cyc[i]) begin
      k = kind_of(commit_pc[i]);
      if (k == 0) iter++;
      if (k < 0 || iter < ex_iter || iter >= ex_iter + ex_span) continue;
      if (lo < 0) lo = commit_cyc[i] - first;
      hi = commit_cyc[i] - first;
      $display("first point: iteration %0d: %s committed %0d cycles after core 0's first commit",
               iter, kind_name[k], commit_cyc[i] - first);
    end
    grpt.check(lo >= 0 && latency > 0, $sformatf(
               "first point: loop commits of iterations %0d .. %0d not found (latency %0d)",
               ex_iter, ex_iter + ex_span - 1, latency));
    if (lo < 0 || latency <= 0) begin
      finish();
      return;
    end
    lo = lo - 1;
    hi = hi + 1;
    $display("%s", $sformatf({"exit window: acceptance %0d .. %0d cycles after core 0's first ",
                              "commit (%0d cycles; the host's write is accepted %0d cycles ",
                              "after its call)"}, lo, hi, hi - lo + 1, latency));
    print_cpu("exit_sweep after the first point");
    // the sweep: points until every cycle of the window has had the acceptance, at most
    // +ex_retries more than the window's cycles
    foreach (lat[i]) lat[i] = latency;
    for (longint a = lo; a <= hi; a++) want.push_back(a);
    retries = 0;
    while (want.size() > 0 && retries < ex_retries + 32'(hi - lo + 1)) begin
      run_point(1'b1, first, issued, accepted, retries % 4);
      record(first, accepted, aim);
      retries++;
    end
    retries = retries - 32'(hi - lo + 1 - want.size());
    for (longint a = lo; a <= hi; a++) begin
      grpt.check(offset_hit.exists(a), $sformatf(
                 "no point accepted the exit %0d cycles after core 0's first commit", a));
    end
    for (int unsigned i = 0; i < Kinds; i++) begin
      grpt.check(kind_hits[i] > 0, $sformatf(
                 "no point accepted the exit in a cycle in which core 0 committed its %s",
                 kind_name[i]));
    end
    $display("%s", $sformatf({"exit_sweep: %0d points: the first, %0d that each hit a new ",
                              "cycle of the window of %0d, %0d that hit one already hit; exit ",
                              "accepted in a cycle of a commit of lw %0d, sw %0d, amoadd.w ",
                              "%0d, uncached sw %0d times"}, points, points - 1 - retries,
                             hi - lo + 1, retries, kind_hits[0], kind_hits[1], kind_hits[2],
                             kind_hits[3]));
    print_cpu("exit_sweep");
    finish();
  endtask

  // A point's acceptance cycle against the loop: what core 0 committed in it.
  function void record(longint first, longint accepted, longint aimed);
    longint off;
    int     k;
    string  what;
    if (accepted < 0) return;
    off = accepted - first;
    offset_hit[off] = 1'b1;
    foreach (want[i]) begin
      if (want[i] == off) begin
        want.delete(i);
        break;
      end
    end
    k = kind_at(accepted);
    what = "";
    if (k >= 0) begin
      kind_hits[k]++;
      what = {", in the cycle of its ", kind_name[k]};
    end
    $display("point %0d: aimed at %0d, exit accepted %0d cycles after core 0's first commit%s",
             points, aimed, off, what);
  endfunction
endclass
