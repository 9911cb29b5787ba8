// top_test_debug_steptrap: a single step whose instruction traps (the core document, Debug:
// with dcsr.step one instruction issues or one trap is taken, and when the trap is taken dpc
// is the trap handler). Every core runs top_debug.S built with DEBUG_TRAP: after the loop an
// ecall into a handler that returns past it (Spike runs the same). The debugger halts a hart,
// sets trigger 0 on the ecall's PC and resumes: the hart halts before the ecall. With the
// trigger off and dcsr.step set, one step takes the trap: one record (Spike's exception
// record) commits, the hart halts with dcsr.cause = step, dpc = the handler, mcause = 11
// (ecall from M mode) and mepc = the ecall. Three more steps run the handler; with step off
// the hart runs to its end, matching Spike.
class top_test_debug_steptrap extends top_debug_base;
  localparam logic [31:0] McontrolExec = 32'h2800_104C;

  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  virtual task body();
    int unsigned        h;
    logic        [31:0] value;
    logic        [31:0] ecall_pc;
    logic        [31:0] handler;
    int unsigned        idx;
    bit                 ok;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    h        = $urandom_range(cfg.num_cores - 1);
    ecall_pc = env.prog_symbol(h, "tb_debug_ecall");
    handler  = env.prog_symbol(h, "tb_debug_handler");
    dbg.halt(h, ok);
    if (!ok) return;
    check_hart_regs(h, CauseHaltReq);
    dbg.reg_write(16'h07A0, 32'h0);
    dbg.reg_write(16'h07A2, ecall_pc);
    dbg.reg_write(16'h07A1, McontrolExec);
    dbg.resume(h, ok, 1'b1, 20000);
    if (!ok) return;
    repeat (4) @(posedge env.ctrl.clk_core_i);
    check_hart_regs(h, CauseTrigger);
    drpt.check(dbg.view.next_pc(h) == ecall_pc, $sformatf(
               "hart %0d halted before %h, the ecall is at %h", h, dbg.view.next_pc(h), ecall_pc));
    dbg.reg_write(16'h07A1, 32'h2000_0000);
    // the step that takes the trap
    dbg.reg_write(16'h07B0, DcsrBase | (32'(CauseTrigger) << 6) | 32'h4);
    idx = env.mon[h].sb.index;
    dbg.resume(h, ok, 1'b1);
    if (!ok) return;
    repeat (4) @(posedge env.ctrl.clk_core_i);
    drpt.check(env.mon[h].sb.index == idx + 1, $sformatf(
               "hart %0d: %0d records in the step over the ecall", h, env.mon[h].sb.index - idx));
    drpt.check(env.mon[h].sb.expected[idx].trap, $sformatf(
               "hart %0d: Spike's record of the step is not a trap", h));
    dbg.view.dcsr_expect[h] = DcsrBase | (32'(CauseStep) << 6) | 32'h4;
    dbg.reg_read(16'h07B0, value);
    dbg.reg_read(16'h07B1, value);
    drpt.check(value == handler, $sformatf(
               "hart %0d: dpc %h after the trapping step, handler %h", h, value, handler));
    dbg.reg_read(16'h0342, value);
    drpt.check(value == 32'd11, $sformatf("hart %0d: mcause %h after the ecall", h, value));
    dbg.reg_read(16'h0341, value);
    drpt.check(value == ecall_pc, $sformatf(
               "hart %0d: mepc %h, the ecall is at %h", h, value, ecall_pc));
    for (int unsigned i = 0; i < 3; i++) begin
      idx = env.mon[h].sb.index;
      dbg.resume(h, ok, 1'b1);
      if (!ok) return;
      repeat (4) @(posedge env.ctrl.clk_core_i);
      drpt.check(env.mon[h].sb.index == idx + 1, $sformatf(
                 "hart %0d handler step %0d: %0d records", h, i, env.mon[h].sb.index - idx));
      dbg.reg_read(16'h07B1, value);
      drpt.check(
        value == dbg.view.next_pc(h), $sformatf(
        "hart %0d handler step %0d: dpc %h, Spike's next PC %h", h, i, value, dbg.view.next_pc(h)));
    end
    dbg.reg_write(16'h07B0, DcsrBase);
    dbg.resume(h, ok);
    env.wait_cores();
    finish_debug();
  endtask
endclass
