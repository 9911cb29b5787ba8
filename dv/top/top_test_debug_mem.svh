// top_test_debug_mem: abstract memory access while every core runs. Scratchpad (the host's
// region): 32-, 16- and 8-bit writes with postincrement, read back with reads of every size with
// and without postincrement, through the debug module (compared with the cluster model, which
// the debugger's writes enter) and through the slave port (the host scoreboard compares with the
// same model), data1 after each access; words the cores write read as the model knows them (or
// not compared). Peripherals: cluster control's ID in words, halfwords and bytes, VERSION,
// FETCH_EN, a BOOT_ADDR written, read back and restored. Fabric memory: the same write and read
// pattern above the cores' windows, each written byte checked in the AXI memory agent's image,
// and program bytes read. cmderr 5: a hole, misaligned addresses of each size, the per-core
// alias page, a page that does not exist, an AXI error response (SLVERR region) on read and
// write, with data1 not incremented; cmderr 2: aamsize 3. cmderr 1: a fabric read made slow
// (memory latency 400 cycles) is running when data0 is written, data1 read and command written
// again: each sets or keeps cmderr = 1 and changes nothing; the read still completes into data0.
class top_test_debug_mem extends top_debug_base;
  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  // Writes 4 words, 4 halfwords and 4 bytes from base with postincrement, reads them back.
  task pattern(logic [31:0] base);
    logic [31:0] value;
    dbg.dm_write(dbg.RegData1, base);
    for (int i = 0; i < 4; i++) dbg.mem_write_here(2, $urandom, 1'b1);
    for (int i = 0; i < 4; i++) dbg.mem_write_here(1, $urandom, 1'b1);
    for (int i = 0; i < 4; i++) dbg.mem_write_here(0, $urandom, 1'b1);
    dbg.dm_write(dbg.RegData1, base);
    for (int i = 0; i < 6; i++) dbg.mem_read_here(2, value, 1'b1);
    dbg.dm_write(dbg.RegData1, base);
    for (int i = 0; i < 12; i++) dbg.mem_read_here(1, value, 1'b1);
    dbg.dm_write(dbg.RegData1, base + 32'h10);
    for (int i = 0; i < 12; i++) dbg.mem_read_here(0, value, 1'b1);
    // without postincrement data1 stays
    dbg.mem_read(base + 32'h4, 2, value);
    dbg.mem_read(base + 32'h6, 1, value);
    dbg.mem_read(base + 32'h13, 0, value);
  endtask

  task spm_part();
    logic [31:0] value;
    logic [ 1:0] resp;
    logic [31:0] base;
    base = cfg.spm_host();
    pattern(base);
    for (int i = 0; i < 7; i++) begin
      logic [31:0] want;
      bit          known;
      bit          err;
      env.host.read32(cfg.slv_spm(base + 32'(4 * i)), value, resp);
      env.expect_resp("scratchpad read after debug writes", resp, 2'b00);
      dbg.view.mem_read(base + 32'(4 * i), 4, want, known, err);
      drpt.check(known && !err && (value == want), $sformatf(
                 "scratchpad word %h through the slave port: %h, the debugger wrote %h",
                 base + 32'(4 * i),
                 value,
                 want
                 ));
    end
    // words a core writes: compared where the cluster model knows them
    dbg.mem_read(cfg.spm_own(0), 2, value);
    dbg.mem_read(cfg.spm_own(cfg.num_cores - 1) + 32'h40, 1, value);
  endtask

  task periph_part();
    logic [31:0] value;
    logic [31:0] ctrl;
    logic [31:0] boot;
    ctrl = dl_pkg::PeriphBase + {dl_pkg::PageClusterCtrl, 12'h000};
    dbg.mem_read(ctrl, 2, value);  // ID
    dbg.dm_write(dbg.RegData1, ctrl);
    for (int i = 0; i < 4; i++) dbg.mem_read_here(0, value, 1'b1);
    dbg.dm_write(dbg.RegData1, ctrl);
    for (int i = 0; i < 2; i++) dbg.mem_read_here(1, value, 1'b1);
    dbg.mem_read(ctrl + 32'h004, 2, value);  // VERSION
    dbg.mem_read(ctrl + 32'h010, 2, value);  // FETCH_EN
    boot = ctrl + 32'h040 + 32'(4 * (cfg.num_cores - 1));
    dbg.mem_read(boot, 2, value);
    dbg.mem_write(boot, 2, 32'h8000_4000);
    dbg.mem_read(boot, 2, value);
    drpt.check(value == 32'h8000_4000, $sformatf("BOOT_ADDR written by the debugger reads %h", value
               ));
    dbg.mem_write(boot, 2, cfg.fab_base(cfg.num_cores - 1));
    dbg.mem_read(boot, 2, value);
  endtask

  task fabric_part();
    logic [31:0] value;
    logic [31:0] base;
    base = dl_pkg::FabricBase + 32'h0007_0000;
    pattern(base);
    foreach (dbg.view.fab_written[a]) begin
      byte unsigned got;
      got = env.mem.image.read_byte(64'(a));
      drpt.check(got == dbg.view.fab_written[a], $sformatf(
                 "fabric byte %h: %h, the debugger wrote %h", a, got, dbg.view.fab_written[a]));
    end
    drpt.check(dbg.view.fab_written.size() == 28, $sformatf(
               "%0d fabric bytes written, expected 28", dbg.view.fab_written.size()));
    // program bytes
    dbg.mem_read(cfg.fab_base(0), 2, value);
    dbg.mem_read(loop_pc[0], 1, value);
  endtask

  task error_part();
    logic [31:0] value;
    logic [31:0] err_base;
    dl_axi_agent_pkg::dl_axi_err_region region;
    dbg.mem_read(32'h2000_0000, 2, value, 1'b1, 3'd5);  // hole
    dbg.mem_write(32'h0000_0100, 0, 32'h1, 1'b1, 3'd5);
    dbg.mem_read(32'h1040_0000, 1, value, 1'b1, 3'd5);  // between peripherals and fabric
    dbg.mem_read(cfg.spm_host() + 32'h1, 2, value, 1'b1, 3'd5);  // misaligned
    dbg.mem_read(cfg.spm_host() + 32'h2, 2, value, 1'b1, 3'd5);
    dbg.mem_write(cfg.spm_host() + 32'h3, 1, 32'h1, 1'b1, 3'd5);
    dbg.mem_read(dl_pkg::FabricBase + 32'h0007_0001, 1, value, 1'b1, 3'd5);
    dbg.mem_read(dl_pkg::PeriphBase + {dl_pkg::PageCoreAlias, 12'h000}, 2, value, 1'b1, 3'd5);
    dbg.mem_read(dl_pkg::PeriphBase + {8'h30, 12'h000}, 2, value, 1'b1, 3'd5);
    dbg.mem_write(dl_pkg::PeriphBase + {8'h30, 12'h004}, 2, 32'h1, 1'b1, 3'd5);
    dbg.mem_read(cfg.spm_host(), 3, value, 1'b1, 3'd2);  // aamsize 3
    err_base = dl_pkg::FabricBase + 32'h0007_1000;
    region   = env.mem.add_error(64'(err_base), 64'(err_base + 32'h100), 2'b10);
    dbg.mem_read(err_base + 32'h8, 2, value, 1'b1, 3'd5);
    dbg.mem_write(err_base + 32'h10, 1, 32'h55, 1'b1, 3'd5);
    region.shots = 0;
  endtask

  task busy_part();
    logic [31:0] value;
    logic [ 2:0] err;
    env.mem_cfg.set_latency(400, 420);
    dbg.dm_write(dbg.RegData1, dl_pkg::FabricBase + 32'h0007_0000);
    dbg.dm_write(dbg.RegCommand, dbg.CmdMemRead | (32'd2 << 20));
    dbg.dm_write(dbg.RegData0, 32'h7777_7777);  // busy: cmderr 1
    dbg.dm_read(dbg.RegData1, value);
    dbg.dm_write(dbg.RegCommand, dbg.CmdMemRead | (32'd2 << 20));
    dbg.dm_write(dbg.RegAbstractCs, 32'h0000_0700);  // ignored while busy
    dbg.wait_command(err);
    drpt.check(err == 3'd1, $sformatf("cmderr %0d after accesses during a command", err));
    dbg.dm_read(dbg.RegData0, value);  // the read's result
    dbg.dm_write(dbg.RegAbstractCs, 32'h0000_0700);
    dbg.wait_command(err);
    env.mem_cfg.set_latency(2, cfg.mem_lat_max);
  endtask

  virtual task body();
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    spm_part();
    periph_part();
    fabric_part();
    error_part();
    busy_part();
    env.wait_cores();
    finish_debug();
  endtask
endclass
