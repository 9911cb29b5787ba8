// top_test_debug_trigger: both triggers of a hart, programmed by abstract register access
// while it is halted: tselect, tdata2 = a PC the hart will execute (taken from Spike's trace:
// a record some way ahead), tdata1 = mcontrol with dmode, action 1 (enter debug mode), m, u
// and execute; tdata1, tdata2 and tselect read back as written. On resume the hart halts with
// dcsr.cause = trigger and dpc = that PC, having committed exactly the records before that
// PC's next occurrence in Spike's trace. Trigger 0 fires first (a PC 37 records ahead), then
// it is switched off (tdata1 = type only) and trigger 1, set to a PC of top_prog.S's code
// (thousands of records later), fires; with both off the hart runs
// to the end of its program, matching Spike.
class top_test_debug_trigger extends top_debug_base;
  localparam logic [31:0] McontrolExec = 32'h2800_104C;  // type 2, dmode, action 1, m, u, execute

  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  // The index of the first record from index on whose PC is pc.
  function int unsigned first_at(int unsigned h, logic [31:0] pc);
    dl_core_scoreboard sb;
    sb = env.mon[h].sb;
    for (int unsigned k = sb.index; k < sb.expected.size(); k++) begin
      if (sb.expected[k].pc == pc) return k;
    end
    return sb.expected.size();
  endfunction

  // ahead: the target is the PC of the record that far ahead (0: of the record 300 before the
  // end of the program, in top_prog.S's code, so that the hart runs the rest of the loop first).
  task fire(int unsigned h, int unsigned trig, int unsigned ahead);
    logic        [31:0] value;
    logic        [31:0] target;
    int unsigned        at;
    bit                 ok;
    if (ahead == 0) target = env.mon[h].sb.expected[env.mon[h].sb.expected.size()-300].pc;
    else target = env.mon[h].sb.expected[env.mon[h].sb.index+ahead].pc;
    at = first_at(h, target);
    dbg.reg_write(16'h07A0, 32'(trig));
    dbg.reg_read(16'h07A0, value);
    dbg.reg_write(16'h07A2, target);
    dbg.reg_write(16'h07A1, McontrolExec);
    dbg.reg_read(16'h07A1, value);
    dbg.reg_read(16'h07A2, value);
    $display("[%0d] hart %0d trigger %0d at %h (record %0d, now %0d)", env.ctrl.cycle, h, trig,
             target, at, env.mon[h].sb.index);
    // the far target is thousands of commits away: poll long enough
    dbg.resume(h, ok, 1'b1, 20000);
    if (!ok) return;
    repeat (4) @(posedge env.ctrl.clk_core_i);
    drpt.check(env.mon[h].sb.index == at, $sformatf(
               "hart %0d trigger %0d: halted after record %0d, expected %0d",
               h,
               trig,
               env.mon[h].sb.index,
               at
               ));
    check_hart_regs(h, CauseTrigger);
    drpt.check(
      dbg.view.next_pc(h) == target, $sformatf(
      "hart %0d trigger %0d: next PC %h, trigger at %h", h, trig, dbg.view.next_pc(h), target));
    // off again: type only
    dbg.reg_write(16'h07A0, 32'(trig));
    dbg.reg_write(16'h07A1, 32'h2000_0000);
    dbg.reg_read(16'h07A1, value);
  endtask

  virtual task body();
    int unsigned h;
    bit          ok;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    h = $urandom_range(cfg.num_cores - 1);
    dbg.halt(h, ok);
    if (ok) begin
      check_hart_regs(h, CauseHaltReq);
      fire(h, 0, 37);
      fire(h, 1, 0);
      dbg.resume(h, ok);
    end
    env.wait_cores();
    finish_debug();
  endtask
endclass
