// top_test_debug_halt: halt and resume of every hart while the others run independently. After
// dmactive (the rules while it is 0 are top_test_debug_inactive's), hart by hart in random
// order: dmstatus havereset and its ackhavereset, haltreq until allhalted, no commit
// while halted while another hart commits, haltsum0, dpc, dcsr (cause haltreq), mstatus, misa,
// mhartid and GPRs against the model (Spike's trace), a GPR and mscratch changed and restored,
// another hart selected reads running, resumereq until allresumeack and allrunning, and the
// hart commits again. Nonexistent harts (hartsel = NumCores and the largest hartsel) read
// nonexistent. Every core's commits then match Spike's to the end of its program.
class top_test_debug_halt extends top_debug_base;
  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  task hart_round(int unsigned h);
    logic   [31:0] value;
    bit            ok;
    longint        r;
    dbg.select(h);
    dbg.dm_read(dbg.RegDmStatus, value);  // havereset from the cluster reset
    dbg.dm_write(dbg.RegDmControl, dbg.DmAckHaveReset | dbg.DmActive | (32'(h) << 16));
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.halt(h, ok);
    if (!ok) return;
    $display("[%0d] hart %0d halted after %0d commits, next PC %h", env.ctrl.cycle, h,
             env.mon[h].sb.index, dbg.view.next_pc(h));
    check_halted_quiet(h);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.dm_read(dbg.RegHaltSum0, value);
    drpt.check(value[h], $sformatf("haltsum0 %h without hart %0d", value, h));
    check_hart_regs(h, CauseHaltReq);
    modify_and_restore(h);
    // another hart reads running (or halted if its program ended elsewhere: the model knows)
    dbg.select((h + 1) % cfg.num_cores);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.select(h);
    r = env.mon[h].retired;
    dbg.resume(h, ok);
    repeat (100) @(posedge env.ctrl.clk_core_i);
    drpt.check(env.mon[h].done || (env.mon[h].retired > r), $sformatf(
               "hart %0d commits nothing after its resume", h));
    dbg.dm_read(dbg.RegDmStatus, value);
  endtask

  virtual task body();
    int unsigned order[$];
    logic [31:0] value;
    int unsigned rounds;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    dbg.dm_read(dbg.RegDmControl, value);
    dbg.dm_read(dbg.RegHartInfo, value);
    dbg.dm_read(dbg.RegAbstractCs, value);
    for (int unsigned c = 0; c < cfg.num_cores; c++) order.push_back(c);
    order.shuffle();
    rounds = 0;
    foreach (order[i]) begin
      if (!far_from_end(order[i])) continue;
      hart_round(order[i]);
      rounds++;
    end
    drpt.check(rounds >= (cfg.num_cores + 1) / 2, $sformatf(
               "only %0d of %0d harts were halted (the others ended first)", rounds, cfg.num_cores
               ));
    // nonexistent harts
    dbg.select(cfg.num_cores);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.select(1023);
    dbg.dm_read(dbg.RegDmControl, value);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.select(0);
    env.wait_cores();
    finish_debug();
  endtask
endclass
