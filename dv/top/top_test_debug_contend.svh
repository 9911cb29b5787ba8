// top_test_debug_contend: the debug module's scratchpad accesses against slave lane 0 under
// load (the scratchpad merge ahead of lane 0, round-robin between the two). While every core
// runs and the host sends random bursts into its own region through the slave port (compared
// with the cluster model by the host scoreboard), the debugger writes and reads the shared
// region above its first word (8-, 16- and 32-bit, with postincrement) and, in between,
// fabric memory and cluster control's ID. Each command must end within the poll limit (the
// merge lets neither side starve) and each read return what the debugger wrote; the host's
// bursts must all complete with the right data.
class top_test_debug_contend extends top_debug_base;
  top_host_traffic traffic;
  bit              traffic_done;

  function new(top_cfg cfg);
    super.new(cfg);
    traffic = new(cfg, env.host);
  endfunction

  task host_load();
    traffic_done = 1'b0;
    traffic.run(100000);
    traffic_done = 1'b1;
  endtask

  virtual task body();
    logic [31:0] value;
    logic [31:0] base;
    int unsigned rounds;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    fork
      host_load();
    join_none
    base   = cfg.spm_shared() + 32'h40;
    rounds = 0;
    while (rounds < 12) begin
      logic [31:0] at;
      at = base + 32'(16 * $urandom_range((cfg.region_bytes - 32'h80) / 16 - 1));
      dbg.dm_write(dbg.RegData1, at);
      dbg.mem_write_here(2, $urandom, 1'b1);
      dbg.mem_write_here(1, $urandom, 1'b1);
      dbg.mem_write_here(0, $urandom, 1'b1);
      dbg.mem_write_here(0, $urandom, 1'b1);
      dbg.mem_write_here(2, $urandom, 1'b1);
      dbg.dm_write(dbg.RegData1, at);
      for (int i = 0; i < 4; i++) dbg.mem_read_here(1, value, 1'b1);
      dbg.mem_read(at, 2, value);
      dbg.mem_read(at + 32'h4, 2, value);
      if (rounds % 4 == 0) begin
        dbg.mem_read(dl_pkg::PeriphBase, 2, value);
        dbg.mem_read(cfg.fab_base(0), 2, value);
      end
      rounds++;
    end
    traffic.stop = 1'b1;
    while (!traffic_done) @(posedge env.ctrl.clk_core_i);
    $display("host traffic beside the debugger: %0d writes, %0d reads, %0d bytes checked",
             traffic.writes, traffic.reads, traffic.bytes_checked);
    drpt.check(traffic.writes + traffic.reads > 20, $sformatf(
               "only %0d host bursts beside the debugger", traffic.writes + traffic.reads));
    env.wait_cores();
    finish_debug();
  endtask
endclass
