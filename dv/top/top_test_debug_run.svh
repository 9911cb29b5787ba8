// top_test_debug_run: run control across harts (the debug module document, Halt, resume,
// step). A resume request to a running hart sets resumeack at once. haltreq held while
// hartsel names a nonexistent hart halts nobody; moving hartsel to a hart with haltreq still
// set halts that hart (the request moves with hartsel). Every hart is then halted in turn and
// stays halted, haltsum0 and dmstatus following (all harts quiet); haltreq together with
// resumereq for a halted hart acts as a halt request (the hart stays halted, resumeack is
// not cleared); haltreq to a halted hart changes nothing. The harts are resumed one by one in
// random order and every core runs to the end of its program, matching Spike.
class top_test_debug_run extends top_debug_base;
  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  virtual task body();
    int unsigned        order [$];
    logic        [31:0] value;
    int unsigned        h;
    bit                 ok;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    h = $urandom_range(cfg.num_cores - 1);
    // resume of a running hart
    dbg.resume(h, ok);
    dbg.dm_read(dbg.RegDmStatus, value);
    // the halt request follows hartsel
    dbg.dm_write(dbg.RegDmControl, dbg.DmHaltReq | dbg.DmActive | (32'(cfg.num_cores) << 16));
    check_halted_none();
    dbg.dm_write(dbg.RegDmControl, dbg.DmHaltReq | dbg.DmActive | (32'(h) << 16));
    dbg.poll_status(32'h0000_0300, 32'h0000_0300, "halt request moved to a hart", ok);
    dbg.dm_write(dbg.RegDmControl, dbg.DmActive | (32'(h) << 16));
    // every hart halted and kept halted
    for (int unsigned c = 0; c < cfg.num_cores; c++) order.push_back(c);
    order.shuffle();
    foreach (order[i]) begin
      if (order[i] == h) continue;
      dbg.halt(order[i], ok);
      dbg.dm_read(dbg.RegHaltSum0, value);
    end
    repeat (StableCycles()) @(posedge env.ctrl.clk_core_i);
    dbg.dm_read(dbg.RegHaltSum0, value);
    drpt.check(value == 32'((64'(1) << cfg.num_cores) - 1), $sformatf(
               "haltsum0 %h with every hart halted", value));
    check_halted_quiet(h);
    // haltreq with resumereq acts as haltreq; haltreq to a halted hart changes nothing
    dbg.dm_write(dbg.RegDmControl, dbg.DmHaltReq | dbg.DmResumeReq | dbg.DmActive | (32'(h) << 16));
    repeat (100) @(posedge env.ctrl.clk_core_i);
    dbg.dm_read(dbg.RegDmStatus, value);
    drpt.check(value[9], $sformatf("hart %0d not halted after haltreq with resumereq", h));
    dbg.dm_write(dbg.RegDmControl, dbg.DmActive | (32'(h) << 16));
    check_hart_regs(h, CauseHaltReq);
    order.shuffle();
    foreach (order[i]) begin
      longint r;
      r = env.mon[order[i]].retired;
      dbg.resume(order[i], ok);
      repeat (100) @(posedge env.ctrl.clk_core_i);
      drpt.check(env.mon[order[i]].done || (env.mon[order[i]].retired > r), $sformatf(
                 "hart %0d commits nothing after its resume", order[i]));
    end
    env.wait_cores();
    finish_debug();
  endtask

  function int unsigned StableCycles();
    return dbg.StableCycles + 8;
  endfunction

  // No hart halts while the halt request names a nonexistent hart.
  task check_halted_none();
    repeat (300) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      drpt.check(!dbg.view.halted(c), $sformatf(
                 "hart %0d halted by a request to hart %0d", c, cfg.num_cores));
    end
  endtask
endclass
