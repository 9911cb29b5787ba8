// top_test_debug_watch: triggers on data addresses (the core document, Debug: mcontrol with
// exact match on the load/store address, action 1 enters debug mode before the instruction
// executes). The loop of top_debug.S stores to and loads from SPM_OWN + 0x1c0 every iteration.
// Trigger 0 with store = 1 and tdata2 = that address halts the hart with dcsr.cause = trigger
// at its next store there: the next commit Spike expects is that store, and every record before
// it has committed. The trigger is switched to load = 1 (store = 0): the hart halts at the load
// that follows the store. With the trigger off the hart runs to its end, matching Spike.
class top_test_debug_watch extends top_debug_base;
  localparam logic [31:0] McontrolStore = 32'h2800_104A;  // type 2, dmode, action 1, m, u, store
  localparam logic [31:0] McontrolLoad = 32'h2800_1049;  // type 2, dmode, action 1, m, u, load

  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  // The index of the first store to addr from index on.
  function int unsigned next_store(int unsigned h, logic [31:0] addr);
    dl_core_scoreboard sb;
    sb = env.mon[h].sb;
    for (int unsigned k = sb.index; k < sb.expected.size(); k++) begin
      if (!sb.expected[k].trap && sb.expected[k].mem_we && (sb.expected[k].mem_addr == addr)) begin
        return k;
      end
    end
    return sb.expected.size();
  endfunction

  task watch(int unsigned h, logic [31:0] tdata1, int unsigned at, string what);
    logic [31:0] value;
    bit          ok;
    dbg.reg_write(16'h07A0, 32'h0);
    dbg.reg_write(16'h07A1, tdata1);
    dbg.reg_read(16'h07A1, value);
    dbg.reg_read(16'h07A2, value);
    dbg.resume(h, ok, 1'b1, 2000);
    if (!ok) return;
    repeat (4) @(posedge env.ctrl.clk_core_i);
    $display("[%0d] hart %0d %s trigger: halted at record %0d, expected %0d", env.ctrl.cycle, h,
             what, env.mon[h].sb.index, at);
    drpt.check(
      env.mon[h].sb.index == at, $sformatf(
      "hart %0d %s trigger: halted after record %0d, expected %0d", h, what, env.mon[h].sb.index, at
      ));
    check_hart_regs(h, CauseTrigger);
  endtask

  virtual task body();
    int unsigned        h;
    int unsigned        at;
    logic        [31:0] addr;
    logic        [31:0] value;
    bit                 ok;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    h    = $urandom_range(cfg.num_cores - 1);
    addr = cfg.spm_own(h) + 32'h1c0;
    dbg.halt(h, ok);
    if (!ok) return;
    check_hart_regs(h, CauseHaltReq);
    dbg.reg_write(16'h07A0, 32'h0);
    dbg.reg_write(16'h07A2, addr);
    // the store: skip one so that the trigger must wait for a later iteration
    at = next_store(h, addr);
    if (at == env.mon[h].sb.index) at = next_store(h, addr);
    watch(h, McontrolStore, at, "store");
    // the load right after that store
    watch(h, McontrolLoad, env.mon[h].sb.index + 1, "load");
    dbg.reg_write(16'h07A1, 32'h2000_0000);
    dbg.reg_read(16'h07A1, value);
    dbg.resume(h, ok);
    env.wait_cores();
    finish_debug();
  endtask
endclass
