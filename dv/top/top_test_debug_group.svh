// top_test_debug_group: the debug module with a group formed by the host through the
// redundancy unit's mode registers before the cores start (+group=pair: pairs 0 and, where it
// exists, the last pair; +group=triple: triple 0), every core running top_debug.S, the
// redundancy unit's per-cycle model on (top_group_base). For each group: a helper reads
// unavailable in dmstatus (and 0 in haltsum0), a halt request to it halts nobody, a command to
// it ends with cmderr = 4; a halt of the main core's hart halts every member (each core's
// debug_halted, no member commits while another independent core does), the group's dpc, dcsr
// and GPRs read as Spike has them, a GPR written, read back and restored reaches every member
// (the model sees no differing bundle, debug responses included), one step moves every member
// by one commit, and the resume restarts them all. Every program then ends as Spike's, with the
// grouping tests' end checks (memory, shared word, no fault, mode registers).
class top_test_debug_group extends top_group_base;
  top_debugger                   dbg;
  dl_common_tb_pkg::dl_tb_report drpt;
  localparam logic [31:0] DcsrHaltReq = 32'h4000_00C3;
  localparam logic [31:0] DcsrStepped = 32'h4000_0107;

  function new(top_cfg cfg);
    string kind;
    super.new(cfg);
    kind = "pair";
    void'($value$plusargs("group=%s", kind));
    if (kind == "triple") begin
      triple_on[0] = 1'b1;
    end else begin
      pair_on[0] = 1'b1;
      if (num_pairs > 2) pair_on[num_pairs-1] = 1'b1;
    end
    update_groups();
    follow_mains();
    dbg  = new(cfg, env, inj);
    drpt = new("debug_group");
    for (int unsigned c = 0; c < n; c++) dbg.view.is_helper[c] = helper[c];
  endfunction

  function bit member_of(int unsigned c, int unsigned m);
    return grouped[c] && (main_of[c] == m);
  endfunction

  task wait_started(int unsigned count);
    for (int unsigned c = 0; c < n; c++) wait_retired(c, count);
  endtask

  // Every member of main m's group halted (or not), and committing nothing while halted.
  task check_members(int unsigned m, bit want_halted);
    longint r[MaxCores];
    for (int unsigned c = 0; c < n; c++) r[c] = env.mon[c].retired;
    repeat (200) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < n; c++) begin
      if (!member_of(c, m)) continue;
      drpt.check(inj.core_out[c].debug_halted === want_halted, $sformatf(
                 "group of core %0d: member %0d debug_halted %b, expected %b",
                 m,
                 c,
                 inj.core_out[c].debug_halted,
                 want_halted
                 ));
      if (want_halted) begin
        drpt.check(env.mon[c].retired == r[c], $sformatf(
                   "member %0d committed while its group is halted", c));
      end else if (!env.mon[c].done) begin
        drpt.check(env.mon[c].retired > r[c], $sformatf("member %0d commits nothing", c));
      end
    end
  endtask

  task group_round(int unsigned m);
    logic        [31:0] value;
    logic        [31:0] pattern;
    int unsigned        hp;
    int unsigned        idx_before;
    bit                 ok;
    hp = m;
    for (int unsigned c = 0; c < n; c++) if (member_of(c, m) && helper[c]) hp = c;
    // the helper: unavailable, its halt request halts nobody, a command to it fails
    dbg.select(hp);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.dm_write(dbg.RegDmControl, dbg.DmHaltReq | dbg.DmActive | (32'(hp) << 16));
    check_members(m, 1'b0);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.reg_read(16'h1000 + 16'd10, value, 3'd4);
    dbg.dm_write(dbg.RegDmControl, dbg.DmActive | (32'(hp) << 16));
    // the main core's hart: the whole group
    dbg.halt(m, ok);
    if (!ok) return;
    $display("[%0d] group of core %0d halted after %0d commits", env.ctrl.cycle, m,
             env.mon[m].sb.index);
    check_members(m, 1'b1);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.dm_read(dbg.RegHaltSum0, value);
    dbg.select(hp);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.select(m);
    dbg.view.dcsr_expect[m] = DcsrHaltReq;
    dbg.view.dcsr_known[m]  = 1'b1;
    dbg.reg_read(16'h07B1, value);
    drpt.check(value == dbg.view.next_pc(m), $sformatf(
               "group %0d: dpc %h, Spike's next PC %h", m, value, dbg.view.next_pc(m)));
    dbg.reg_read(16'h07B0, value);
    dbg.reg_read(16'h0F14, value);  // mhartid: the logical ID
    dbg.reg_read(16'h1000 + 16'd12, value);
    dbg.reg_read(16'h1000 + 16'd22, value);
    pattern = $urandom;
    dbg.reg_write(16'h1000 + 16'd13, pattern);
    dbg.reg_read(16'h1000 + 16'd13, value);
    dbg.reg_write(16'h1000 + 16'd13, dbg.view.spike_gpr(m, 13));
    dbg.view.restored(m);
    dbg.reg_read(16'h1000 + 16'd13, value);
    // one step of the group
    dbg.reg_write(16'h07B0, DcsrHaltReq | 32'h4);
    idx_before = env.mon[m].sb.index;
    dbg.resume(m, ok, 1'b1);
    repeat (4) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < n; c++) begin
      if (!member_of(c, m)) continue;
      drpt.check(env.mon[c].sb.index == idx_before + 1, $sformatf(
                 "member %0d: %0d commits in one step", c, env.mon[c].sb.index - idx_before));
    end
    dbg.view.dcsr_expect[m] = DcsrStepped;
    dbg.reg_read(16'h07B0, value);
    dbg.reg_read(16'h07B1, value);
    dbg.reg_write(16'h07B0, DcsrHaltReq);
    dbg.resume(m, ok);
    check_members(m, 1'b0);
  endtask

  virtual task body();
    fault_rec_t none[$];
    fork
      model_run();
    join_none
    dbg.start();
    set_modes();
    env.boot();
    wait_started(50);
    dbg.activate();
    for (int unsigned m = 0; m < n; m++) begin
      if (grouped[m] && !helper[m]) group_round(m);
    end
    wait_ends();
    end_run();
    grpt.check(mismatch_cycles == 0, $sformatf(
               "%0d cycles with differing bundles in a group", mismatch_cycles));
    grpt.check(events.size() == 0, $sformatf("%0d fault events", events.size()));
    check_log(none);
    $display("%s", dbg.stats());
    finish();
  endtask
endclass
