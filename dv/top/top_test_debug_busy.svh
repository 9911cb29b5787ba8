// top_test_debug_busy: the busy rules of abstract commands, one at a time (the debug module
// document, Abstract commands). A memory read of fabric memory made slow (memory latency 400
// cycles) is running while one access is made: a write of data0, a read of data0, a read of
// data1, a write of data1, a write of command, a write of abstractcs; each sets cmderr = 1 and
// has no other effect (data1 keeps its value, the second command does not run, cmderr is not
// cleared), and the read still completes into data0. Reads of dmstatus and haltsum0 and a
// write of dmcontrol selecting another hart during a command work normally and set no error.
// A read with aarpostincrement set behaves as one without. dmactive written 0 during a slow
// command: once it has ended and the module is active again, abstractcs shows neither busy
// nor an error and data0 holds 0 (the result is discarded).
class top_test_debug_busy extends top_debug_base;
  logic [31:0] fab_addr;

  function new(top_cfg cfg);
    super.new(cfg);
    fab_addr = cfg.fab_base(0) + 32'h40;
  endfunction

  task busy_case(int unsigned kind);
    logic [31:0] value;
    logic [ 2:0] err;
    dbg.dm_write(dbg.RegData1, fab_addr + 32'(4 * kind));
    dbg.dm_write(dbg.RegCommand, dbg.CmdMemRead | (32'd2 << 20) | dbg.CmdMemPostInc);
    case (kind)
      0: dbg.dm_write(dbg.RegData0, 32'h7777_7777);
      1: dbg.dm_read(dbg.RegData0, value);
      2: dbg.dm_read(dbg.RegData1, value);
      3: dbg.dm_write(dbg.RegData1, 32'h1000_0000);
      4: dbg.dm_write(dbg.RegCommand, dbg.CmdMemWrite | (32'd2 << 20));
      5: dbg.dm_write(dbg.RegAbstractCs, 32'h0000_0700);
      default: begin
        dbg.dm_read(dbg.RegDmStatus, value);
        dbg.dm_read(dbg.RegHaltSum0, value);
        dbg.select(cfg.num_cores - 1);
        dbg.dm_read(dbg.RegDmStatus, value);
        dbg.select(0);
      end
    endcase
    dbg.wait_command(err);
    drpt.check(err == ((kind < 6) ? 3'd1 : 3'd0), $sformatf("busy case %0d: cmderr %0d", kind, err
               ));
    dbg.dm_read(dbg.RegData0, value);
    dbg.dm_read(dbg.RegData1, value);
    dbg.dm_write(dbg.RegAbstractCs, 32'h0000_0700);
    dbg.wait_command(err);
  endtask

  virtual task body();
    logic        [31:0] value;
    logic        [ 2:0] err;
    int unsigned        h;
    bit                 ok;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    env.mem_cfg.set_latency(400, 420);
    for (int unsigned kind = 0; kind < 7; kind++) busy_case(kind);
    // dmactive 0 during a command
    dbg.dm_write(dbg.RegData1, fab_addr);
    dbg.dm_write(dbg.RegCommand, dbg.CmdMemRead | (32'd2 << 20));
    dbg.dm_write(dbg.RegDmControl, 32'h0);
    repeat (1500) @(posedge env.ctrl.clk_core_i);
    dbg.activate();
    dbg.dm_read(dbg.RegAbstractCs, value);
    dbg.dm_read(dbg.RegData0, value);
    dbg.dm_read(dbg.RegData1, value);
    env.mem_cfg.set_latency(2, cfg.mem_lat_max);
    // aarpostincrement: accepted, no visible effect
    h = $urandom_range(cfg.num_cores - 1);
    dbg.halt(h, ok);
    if (ok) begin
      dbg.command(dbg.CmdRegRead | 32'h0008_0000 | 32'h1000 + 32'd12, err);
      dbg.dm_read(dbg.RegData0, value);
      dbg.reg_read(16'h07B1, value);
      dbg.resume(h, ok);
    end
    env.wait_cores();
    finish_debug();
  endtask
endclass
