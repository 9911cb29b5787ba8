// top_test_debug_step: single steps of a hart while the others run. The halted hart gets
// dcsr.step = 1 by an abstract register write; each resume then commits exactly one
// instruction (one record of Spike's trace) and halts again with dcsr.cause = step and dpc =
// Spike's next PC, dmstatus showing allresumeack and allhalted; the GPRs the loop changes are
// compared after each step. Steps are taken on two harts in turn (one at board-mgmt's first
// and last core). dcsr.step = 0 and a resume then let the hart run to the end of its program,
// matching Spike.
class top_test_debug_step extends top_debug_base;
  int unsigned steps;

  function new(top_cfg cfg);
    super.new(cfg);
    steps = 24;
    void'($value$plusargs("debug_steps=%d", steps));
  endfunction

  task step_hart(int unsigned h);
    logic [31:0] value;
    bit          ok;
    dbg.halt(h, ok);
    if (!ok) return;
    $display("[%0d] hart %0d halted after %0d commits", env.ctrl.cycle, h, env.mon[h].sb.index);
    check_hart_regs(h, CauseHaltReq);
    dbg.reg_write(16'h07B0, DcsrBase | (32'(CauseHaltReq) << 6) | 32'h4);
    dbg.reg_read(16'h07B0, value);
    for (int unsigned i = 0; i < steps; i++) begin
      int unsigned idx_before;
      idx_before = env.mon[h].sb.index;
      dbg.resume(h, ok, 1'b1);
      if (!ok) return;
      // the last commit's trace entry reaches the monitor a cycle after the halt
      repeat (4) @(posedge env.ctrl.clk_core_i);
      drpt.check(
        env.mon[h].sb.index == idx_before + 1, $sformatf(
        "hart %0d step %0d: %0d commits, expected 1", h, i, env.mon[h].sb.index - idx_before));
      dbg.view.dcsr_expect[h] = DcsrBase | (32'(CauseStep) << 6) | 32'h4;
      dbg.reg_read(16'h07B0, value);
      dbg.reg_read(16'h07B1, value);
      drpt.check(value == dbg.view.next_pc(h), $sformatf(
                 "hart %0d step %0d: dpc %h, Spike's next PC %h", h, i, value, dbg.view.next_pc(h)
                 ));
      dbg.reg_read(16'h1000 + 16'd12, value);  // a2
      dbg.reg_read(16'h1000 + 16'd14, value);  // a4
      dbg.reg_read(16'h1000 + 16'd15, value);  // a5
    end
    dbg.reg_write(16'h07B0, DcsrBase);
    dbg.resume(h, ok);
  endtask

  virtual task body();
    int unsigned first;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    first = $urandom_range(cfg.num_cores - 1);
    step_hart(first);
    step_hart((first + cfg.num_cores - 1) % cfg.num_cores);
    env.wait_cores();
    finish_debug();
  endtask
endclass
