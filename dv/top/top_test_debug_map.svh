// top_test_debug_map: the address map of abstract memory access at the edges of every region
// (architecture, Address map; the debug module document, Abstract commands): the first and
// last scratchpad word, the first address above the scratchpad, the word below the
// peripherals, the first and last peripheral words, the first address above them, the word
// below the fabric region, the first and last fabric words, address 0; each reads its value
// (scratchpad as written by the debugger, fabric from the memory agent's image, cluster
// control's ID) or ends with cmderr = 5 and data1 not incremented. Cluster control through the
// register bus: offsets without a register answer an error (cmderr 5), a write to the read-only
// ID is ignored without an error, byte and halfword writes to a BOOT_ADDR change only their
// bytes (registers take byte enables), the register is then restored.
class top_test_debug_map extends top_debug_base;
  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  virtual task body();
    logic [31:0] value;
    logic [31:0] spm_end;
    logic [31:0] ctrl;
    logic [31:0] boot;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    spm_end = dl_pkg::SpmBase + 32'(cfg.spm_bytes);
    // scratchpad edges (the last word lies in the shared region, above its first word)
    dbg.mem_write(spm_end - 32'h4, 2, 32'hC0DE_0001);
    dbg.mem_read(spm_end - 32'h4, 2, value, 1'b1);
    dbg.mem_read(spm_end - 32'h1, 0, value, 1'b1);
    dbg.mem_read(spm_end, 2, value, 1'b1, 3'd5);
    dbg.mem_write(spm_end, 2, 32'h1, 1'b1, 3'd5);
    dbg.mem_read(spm_end + 32'h1000, 2, value, 1'b1, 3'd5);
    dbg.mem_read(dl_pkg::PeriphBase - 32'h4, 2, value, 1'b1, 3'd5);
    dbg.mem_read(dl_pkg::SpmBase - 32'h4, 2, value, 1'b1, 3'd5);
    // peripherals
    dbg.mem_read(dl_pkg::PeriphBase, 2, value, 1'b1);
    dbg.mem_read(32'h102F_FFFC, 2, value, 1'b1, 3'd5);  // page 0xFF: no target
    dbg.mem_read(32'h1030_0000, 2, value, 1'b1, 3'd5);
    dbg.mem_read(32'h7FFF_FFFC, 2, value, 1'b1, 3'd5);
    dbg.mem_read(32'h0000_0000, 2, value, 1'b1, 3'd5);
    // fabric edges
    dbg.mem_read(dl_pkg::FabricBase, 2, value, 1'b1);
    dbg.mem_read(32'hFFFF_FFFC, 2, value, 1'b1);
    dbg.mem_read(32'hFFFF_FFFE, 1, value, 1'b1);
    // cluster control offsets without a register; the read-only ID
    ctrl = dl_pkg::PeriphBase + {dl_pkg::PageClusterCtrl, 12'h000};
    dbg.mem_read(ctrl + 32'h02C, 2, value, 1'b0, 3'd5);
    dbg.mem_read(ctrl + 32'h03C, 2, value, 1'b0, 3'd5);
    dbg.mem_read(ctrl + 32'h040 + 32'(4 * cfg.num_cores), 2, value, 1'b0, 3'd5);
    dbg.mem_read(ctrl + 32'hFFC, 2, value, 1'b0, 3'd5);
    dbg.mem_write(ctrl, 2, 32'h1234_5678);
    dbg.mem_read(ctrl, 2, value);
    // byte enables on BOOT_ADDR of the last core
    boot = ctrl + 32'h040 + 32'(4 * (cfg.num_cores - 1));
    dbg.mem_write(boot + 32'h1, 0, 32'hAB);
    dbg.mem_read(boot, 2, value);
    dbg.mem_write(boot + 32'h2, 1, 32'h8765);
    dbg.mem_read(boot, 2, value);
    dbg.mem_read(boot + 32'h2, 1, value);
    dbg.mem_write(boot, 2, cfg.fab_base(cfg.num_cores - 1));
    dbg.mem_read(boot, 2, value);
    env.wait_cores();
    finish_debug();
  endtask
endclass
