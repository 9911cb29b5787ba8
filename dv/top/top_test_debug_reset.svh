// top_test_debug_reset: cluster reset in the middle of debug traffic. A hart is halted, then a
// process keeps the debug port busy (dmstatus and haltsum0 reads, data0 writes and reads,
// register reads of the halted hart, scratchpad reads, selects) with random idle gaps, and
// rst_ni is asserted at a random point of it (the APB transfer in flight is dropped by the
// agent). After reset the module reads as out of reset (dmactive 0, data0 and cmderr 0, no
// hart halted) and its writes are ignored until dmactive; every hart reads havereset until
// acknowledged; the host boots the cluster again, a hart is halted and resumed once more, and
// every core runs its program from the start to the end, matching Spike.
class top_test_debug_reset extends top_debug_base;
  bit stop;
  bit traffic_done;

  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  task traffic(int unsigned h);
    logic [31:0] value;
    traffic_done = 1'b0;
    while (!stop) begin
      case ($urandom_range(
        5
      ))
        0: dbg.dm_read(dbg.RegDmStatus, value);
        1: dbg.dm_read(dbg.RegHaltSum0, value);
        2: begin
          dbg.dm_write(dbg.RegData0, $urandom);
          dbg.dm_read(dbg.RegData0, value);
        end
        3: if (!stop) dbg.reg_read(16'h1000 + 16'($urandom_range(31)), value);
        4: if (!stop) dbg.mem_read(cfg.spm_host(), 2, value);
        default: dbg.select(h);
      endcase
    end
    traffic_done = 1'b1;
  endtask

  virtual task body();
    int unsigned        h;
    logic        [31:0] value;
    bit                 ok;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    h = $urandom_range(cfg.num_cores - 1);
    dbg.halt(h, ok);
    stop = 1'b0;
    dbg.abort_ok = 1'b1;
    fork
      traffic(h);
    join_none
    repeat (200 + $urandom_range(600)) @(posedge env.ctrl.clk_core_i);
    foreach (env.mon[c]) begin
      drpt.check(!env.mon[c].done, $sformatf("core%0d ended before the reset", c));
    end
    $display("[%0d] reset during debug traffic (%0d APB transfers so far)", env.ctrl.cycle,
             dbg.apb.completed);
    stop = 1'b1;
    env.reset_cluster(6 + $urandom_range(10));
    while (!traffic_done) @(posedge env.ctrl.clk_core_i);
    repeat (50) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < cfg.num_cores; c++) dbg.view.restored(c);
    foreach (env.mon[c]) env.mon[c].restart();
    drpt.check(dbg.apb.completed > 0, "no APB traffic before the reset");
    dbg.abort_ok = 1'b0;
    // out of reset: dmactive 0, data registers 0, writes ignored (dmstatus and abstractcs while
    // dmactive is 0 are top_test_debug_inactive's), then after dmactive the reset values
    dbg.dm_read(dbg.RegDmControl, value);
    dbg.dm_read(dbg.RegData0, value);
    dbg.dm_read(dbg.RegHaltSum0, value);
    dbg.dm_write(dbg.RegData1, 32'h1111_2222);
    dbg.dm_read(dbg.RegData1, value);
    env.boot();
    wait_started(50);
    dbg.activate();
    dbg.dm_read(dbg.RegDmControl, value);
    dbg.dm_read(dbg.RegAbstractCs, value);
    dbg.dm_read(dbg.RegData0, value);
    dbg.dm_read(dbg.RegData1, value);
    dbg.dm_read(dbg.RegHaltSum0, value);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      dbg.select(c);
      dbg.dm_read(dbg.RegDmStatus, value);
      drpt.check(value[19:18] == 2'b11, $sformatf("hart %0d: no havereset after the reset", c));
      dbg.dm_write(dbg.RegDmControl, dbg.DmAckHaveReset | dbg.DmActive | (32'(c) << 16));
      dbg.dm_read(dbg.RegDmStatus, value);
    end
    h = $urandom_range(cfg.num_cores - 1);
    dbg.halt(h, ok);
    if (ok) begin
      check_halted_quiet(h);
      check_hart_regs(h, CauseHaltReq);
      dbg.resume(h, ok);
    end
    env.wait_cores();
    finish_debug();
  endtask
endclass
