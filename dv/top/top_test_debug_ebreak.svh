// top_test_debug_ebreak: ebreak entering debug mode (the core document, Debug: with
// dcsr.ebreakm an ebreak in M mode enters debug mode with cause 1 and dpc = the ebreak). Core 1
// runs top_debug.S built with DEBUG_EBREAK: an ebreak at tb_debug_ebreak after the loop,
// where Spike's reference build has a nop of the same size (left out of the comparison). The
// debugger halts hart 1, sets dcsr.ebreakm and resumes it; the hart must halt at the ebreak
// with dcsr.cause = ebreak and dpc = tb_debug_ebreak, having committed every record before it.
// The debugger then sets dpc past the ebreak, clears ebreakm and resumes: the rest of the run
// matches Spike.
class top_test_debug_ebreak extends top_debug_base;
  localparam logic [31:0] DcsrEbreakM = 32'h0000_8000;
  localparam int unsigned CauseEbreak = 1;

  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  virtual task body();
    logic [31:0] value;
    logic [31:0] eb;
    bit          ok;
    eb = env.prog_symbol(1, "tb_debug_ebreak");
    env.skip_range(1, eb, eb + 32'h4);
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    dbg.halt(1, ok);
    if (!ok) return;
    check_hart_regs(1, CauseHaltReq);
    dbg.reg_write(16'h07B0, DcsrBase | (32'(CauseHaltReq) << 6) | DcsrEbreakM);
    dbg.reg_read(16'h07B0, value);
    dbg.resume(1, ok, 1'b1, 20000);
    if (!ok) return;
    repeat (4) @(posedge env.ctrl.clk_core_i);
    $display("[%0d] hart 1 halted after %0d commits, ebreak at %h", env.ctrl.cycle,
             env.mon[1].sb.index, eb);
    drpt.check(dbg.view.next_pc(1) == eb + 32'h4, $sformatf(
               "hart 1 halted with Spike's next PC %h, the ebreak is at %h", dbg.view.next_pc(1), eb
               ));
    dbg.view.dcsr_expect[1] = DcsrBase | (32'(CauseEbreak) << 6) | DcsrEbreakM;
    dbg.reg_read(16'h07B0, value);
    dbg.view.csr_over[1][16'h07B1] = eb;
    dbg.reg_read(16'h07B1, value);
    drpt.check(value == eb, $sformatf("dpc %h after the ebreak at %h", value, eb));
    dbg.reg_write(16'h07B1, eb + 32'h4);
    dbg.reg_write(16'h07B0, DcsrBase);
    dbg.view.restored(1);
    dbg.reg_read(16'h07B1, value);
    dbg.resume(1, ok);
    env.wait_cores();
    finish_debug();
  endtask
endclass
