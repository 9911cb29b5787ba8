// top_debug_base: the common part of the debug tests: the debugger (APB agent and the debug
// module's model) beside the plain environment, every core running top_debug.S. Helpers of the
// tests: wait until the cores have started; check that a halted hart commits nothing while
// another keeps running; compare a halted hart's registers (dpc, dcsr, mstatus, misa, mhartid
// and GPRs) with the model, whose values come from the commit trace against Spike and the core
// document's reset values; change a GPR and a CSR, read them back and restore them before the
// hart resumes, so that its stream stays Spike's.
class top_debug_base extends top_test_base;
  top_debugger                          dbg;
  dl_common_tb_pkg::dl_tb_report        drpt;
  logic                          [31:0] loop_pc[dl_pkg::MaxCores];
  // dcsr: xdebugver 4, prv M, and the cause of the last entry
  localparam logic [31:0] DcsrBase = 32'h4000_0003;
  localparam int unsigned CauseTrigger = 2;
  localparam int unsigned CauseHaltReq = 3;
  localparam int unsigned CauseStep = 4;

  function new(top_cfg cfg);
    super.new(cfg);
    dbg  = new(cfg, env, top_group_base::inj);
    drpt = new("debug_test");
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      loop_pc[c] = env.prog_symbol(c, "tb_debug_loop");
    end
  endfunction

  // Waits until every core has retired at least n instructions.
  task wait_started(int unsigned n);
    bit all;
    longint start;
    start = env.ctrl.cycle;
    do begin
      @(posedge env.ctrl.clk_core_i);
      all = 1'b1;
      for (int unsigned c = 0; c < cfg.num_cores; c++) all &= env.mon[c].retired >= n;
    end while (!all && (env.ctrl.cycle - start < 50000));
    drpt.check(all, $sformatf("the cores did not retire %0d instructions each", n));
  endtask

  // Whether hart h still runs its program far enough from its end for a debug step.
  function bit far_from_end(int unsigned h);
    return !env.mon[h].done && (env.mon[h].sb.index + 2000 < env.mon[h].sb.expected.size());
  endfunction

  // The halted hart h commits nothing for a while; another running hart keeps committing.
  task check_halted_quiet(int unsigned h);
    longint r_halted;
    longint r_other     [dl_pkg::MaxCores];
    bit     other_moved;
    bit     any_other;
    r_halted = env.mon[h].retired;
    for (int unsigned c = 0; c < cfg.num_cores; c++) r_other[c] = env.mon[c].retired;
    repeat (200) @(posedge env.ctrl.clk_core_i);
    drpt.check(env.mon[h].retired == r_halted, $sformatf(
               "hart %0d committed %0d instructions while halted", h, env.mon[h].retired - r_halted
               ));
    drpt.check(dbg.view.halted(h), $sformatf("hart %0d: slot not halted", h));
    other_moved = 1'b0;
    any_other   = 1'b0;
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      if ((c == h) || env.mon[c].done || dbg.view.halted(c) || dbg.view.helper(c)) continue;
      any_other = 1'b1;
      if (env.mon[c].retired > r_other[c]) other_moved = 1'b1;
    end
    if (any_other) begin
      drpt.check(other_moved, $sformatf("no other hart committed while hart %0d was halted", h));
    end
  endtask

  // The registers of the halted, selected hart h against the model (dcsr with the cause).
  task check_hart_regs(int unsigned h, int unsigned cause, bit step = 1'b0);
    logic [31:0] value;
    dbg.view.dcsr_expect[h] = DcsrBase | (32'(cause) << 6) | (32'(step) << 2);
    dbg.view.dcsr_known[h]  = 1'b1;
    dbg.reg_read(16'h07B1, value);  // dpc
    drpt.check(value == dbg.view.next_pc(h), $sformatf(
               "hart %0d: dpc %h, Spike's next commit is at %h", h, value, dbg.view.next_pc(h)));
    dbg.reg_read(16'h07B0, value);  // dcsr
    dbg.reg_read(16'h0300, value);  // mstatus
    dbg.reg_read(16'h0301, value);  // misa
    dbg.reg_read(16'h0F14, value);  // mhartid
    // the loop's registers and four others, as Spike has them
    dbg.reg_read(16'h1000 + 16'd12, value);  // a2
    dbg.reg_read(16'h1000 + 16'd22, value);  // s6
    dbg.reg_read(16'h1000 + 16'd2, value);  // sp
    repeat (3) begin
      dbg.reg_read(16'h1000 + 16'($urandom_range(31)), value);
    end
  endtask

  // Changes a GPR and mscratch of the halted, selected hart h, reads them back, restores them.
  task modify_and_restore(int unsigned h);
    logic [31:0] value;
    logic [31:0] pattern;
    int unsigned r;
    r       = $urandom_range(31, 1);
    pattern = $urandom;
    dbg.reg_read(16'h1000 + 16'(r), value);
    dbg.reg_write(16'h1000 + 16'(r), pattern);
    dbg.reg_read(16'h1000 + 16'(r), value);
    drpt.check(value == pattern, $sformatf("hart %0d x%0d: wrote %h, read %h", h, r, pattern, value
               ));
    dbg.reg_write(16'h1000 + 16'(r), dbg.view.spike_gpr(h, r));
    dbg.reg_write(16'h1000, 32'hdead_beef);  // x0 stays 0
    dbg.reg_read(16'h1000, value);
    drpt.check(value == 0, $sformatf("hart %0d: x0 reads %h after a write", h, value));
    dbg.reg_write(16'h0340, pattern);  // mscratch
    dbg.reg_read(16'h0340, value);
    dbg.reg_write(16'h0340, 32'h0);
    dbg.view.restored(h);
    dbg.reg_read(16'h1000 + 16'(r), value);
    dbg.reg_read(16'h0340, value);
  endtask

  virtual task finish_debug();
    $display("%s", dbg.stats());
  endtask
endclass
