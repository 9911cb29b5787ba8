// top_test_debug_inactive: the module while dmactive is 0 (the debug module document,
// Registers: every register holds its reset value, writes other than to dmcontrol are ignored,
// havereset is kept). Out of reset, before the cores run: every implemented register read,
// data0, data1 and command written (ignored). After dmactive: data0 and data1 set, a hart halted
// and havereset acknowledged for another; then dmactive written 0 with the hart still halted:
// data0, data1, hartsel and cmderr return to 0, dmstatus shows version, authenticated and the
// kept havereset flags, abstractcs its datacount; writes are ignored again. dmactive once more,
// the hart resumed, and every core runs to its end matching Spike.
class top_test_debug_inactive extends top_debug_base;
  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  task read_all();
    logic [31:0] value;
    dbg.dm_read(dbg.RegDmControl, value);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.dm_read(dbg.RegHartInfo, value);
    dbg.dm_read(dbg.RegAbstractCs, value);
    dbg.dm_read(dbg.RegData0, value);
    dbg.dm_read(dbg.RegData1, value);
    dbg.dm_read(dbg.RegHaltSum0, value);
    dbg.dm_read(dbg.RegCommand, value);
  endtask

  task ignored_writes();
    dbg.dm_write(dbg.RegData0, 32'h1234_5678);
    dbg.dm_write(dbg.RegData1, 32'h9ABC_DEF0);
    dbg.dm_write(dbg.RegCommand, dbg.CmdRegRead | 32'h1001);
    dbg.dm_write(dbg.RegAbstractCs, 32'h0000_0700);
    read_all();
  endtask

  virtual task body();
    int unsigned        h;
    logic        [31:0] value;
    bit                 ok;
    dbg.start();
    read_all();
    ignored_writes();
    env.boot();
    wait_started(50);
    dbg.activate();
    read_all();
    h = $urandom_range(cfg.num_cores - 1);
    dbg.dm_write(dbg.RegDmControl,
                 dbg.DmAckHaveReset | dbg.DmActive | (32'((h + 1) % cfg.num_cores) << 16));
    dbg.halt(h, ok);
    dbg.dm_write(dbg.RegData0, 32'h0F0F_0F0F);
    dbg.dm_write(dbg.RegData1, 32'hF0F0_F0F0);
    dbg.dm_write(dbg.RegDmControl, 32'h0);
    read_all();
    ignored_writes();
    dbg.activate();
    read_all();
    dbg.select(h);
    dbg.dm_read(dbg.RegDmStatus, value);
    if (ok) begin
      check_hart_regs(h, CauseHaltReq);
      dbg.resume(h, ok);
    end
    env.wait_cores();
    finish_debug();
  endtask
endclass
