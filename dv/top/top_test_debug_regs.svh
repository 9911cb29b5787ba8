// top_test_debug_regs: abstract register access and the module's register rules, on a halted
// hart while the others run. APB accesses outside the module's window end with PSLVERR and
// change nothing; unimplemented registers in the window read 0 and ignore writes; PADDR[1:0]
// is ignored; every write has random PSTRB (the whole register is written). On the halted hart:
// all 31 GPRs and dpc, dcsr, mstatus, misa, mhartid, tselect, tdata1, tinfo against the model
// (Spike's trace, the core document's reset values); transfer = 0 succeeds and changes
// nothing; a GPR, mstatus (with its MPP rule), dcsr (ebreakm, prv) and dpc are written, read
// back and restored. cmderr: 2 for aarsize 1 and 3, postexec and command types 1, 3 and 255; 3
// for regno 0x1020 and 0xC000, tcontrol (absent), a write of mhartid; 4 for a running hart and
// a nonexistent one. With cmderr set a command does nothing; cmderr clears bit by bit (write
// 1). The hart then resumes and every core ends as Spike does.
class top_test_debug_regs extends top_debug_base;
  localparam logic [6:0] ZeroRegs[9] = '{
    7'h13,
    7'h14,
    7'h15,
    7'h19,
    7'h20,
    7'h2F,
    7'h30,
    7'h3C,
    7'h7F
  };

  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  task window_rules();
    logic [31:0] value;
    bit          slverr;
    bit          aborted;
    dbg.dm_write(dbg.RegData0, 32'hA5A5_0001);
    dbg.hole_access(32'h0000_0200, 1'b0);
    dbg.hole_access(32'h0000_0210, 1'b1);
    dbg.hole_access(32'h8000_0010, 1'b1);
    dbg.hole_access(32'hFFFF_FFFC, 1'b0);
    dbg.dm_read(dbg.RegData0, value);
    // registers that read 0: unimplemented numbers, command, abstractauto, sbcs, hartinfo
    foreach (ZeroRegs[i]) begin
      dbg.dm_write(ZeroRegs[i], 32'hFFFF_FFFF);
      dbg.dm_read(ZeroRegs[i], value);
    end
    dbg.dm_read(dbg.RegCommand, value);
    dbg.dm_read(dbg.RegAbstractAuto, value);
    dbg.dm_write(dbg.RegAbstractAuto, 32'hFFFF_FFFF);
    dbg.dm_read(dbg.RegAbstractAuto, value);
    dbg.dm_read(dbg.RegSbCs, value);
    dbg.dm_read(dbg.RegHartInfo, value);
    // PADDR[1:0] are ignored
    dbg.apb_write({23'b0, dbg.RegData1, 2'b11}, 32'h1357_9BDF, slverr, aborted);
    drpt.check(!slverr, "data1 write with PADDR[1:0] = 3: PSLVERR");
    dbg.model.write({23'b0, dbg.RegData1, 2'b00}, 32'h1357_9BDF);
    dbg.dm_read(dbg.RegData1, value);
    dbg.apb.access(1'b0, {23'b0, dbg.RegData1, 2'b10}, 32'h0, value, slverr, aborted);
    drpt.check(!slverr && (value == 32'h1357_9BDF), $sformatf(
               "data1 read with PADDR[1:0] = 2: %h, PSLVERR %0d", value, slverr));
  endtask

  task not_supported(logic [31:0] cmd);
    logic [2:0] err;
    dbg.command(cmd, err, 3'd2);
  endtask

  virtual task body();
    int unsigned        h;
    int unsigned        other;
    logic        [31:0] value;
    logic        [ 2:0] err;
    bit                 ok;
    dbg.start();
    env.boot();
    wait_started(50);
    dbg.activate();
    window_rules();
    h     = $urandom_range(cfg.num_cores - 1);
    other = (h + 1) % cfg.num_cores;
    // a running hart and a nonexistent one: halt/resume error
    dbg.select(other);
    dbg.reg_read(16'h1000 + 16'd10, value, 3'd4);
    dbg.select(cfg.num_cores);
    dbg.reg_read(16'h07B1, value, 3'd4);
    dbg.halt(h, ok);
    if (!ok) return;
    $display("[%0d] hart %0d halted after %0d commits", env.ctrl.cycle, h, env.mon[h].sb.index);
    check_hart_regs(h, CauseHaltReq);
    for (int unsigned r = 1; r < 32; r++) dbg.reg_read(16'h1000 + 16'(r), value);
    dbg.reg_read(16'h07A0, value);  // tselect
    dbg.reg_read(16'h07A1, value);  // tdata1
    dbg.reg_read(16'h07A4, value);  // tinfo
    // transfer = 0: the checks only
    dbg.dm_write(dbg.RegData0, 32'h0BAD_F00D);
    dbg.command(32'h0020_0000 | 32'h1005, err);
    dbg.dm_read(dbg.RegData0, value);
    // not supported
    not_supported(32'h0032_0000 | 32'h1001);  // aarsize 3
    not_supported(32'h0012_0000 | 32'h1001);  // aarsize 1
    not_supported(32'h0026_0000 | 32'h1001);  // postexec
    not_supported(32'h0100_0000);  // quick access
    not_supported(32'h0300_0000);
    not_supported(32'hFF00_0000);
    // exception
    dbg.reg_read(16'h1020, value, 3'd3);  // f0
    dbg.reg_read(16'hC000, value, 3'd3);
    dbg.reg_read(16'h07A5, value, 3'd3);  // tcontrol does not exist
    dbg.reg_write(16'h0F14, 32'h5, 3'd3);  // mhartid is read-only
    dbg.reg_read(16'h0F14, value);
    // with cmderr set a command does nothing; cmderr clears by writing 1s
    dbg.dm_write(dbg.RegCommand, 32'h0032_0000 | 32'h1001);
    dbg.wait_command(err);
    drpt.check(err == 3'd2, $sformatf("cmderr %0d after aarsize 3", err));
    dbg.dm_write(dbg.RegData0, 32'hFEED_0001);
    dbg.dm_write(dbg.RegCommand, dbg.CmdRegWrite | 32'h1008);  // s0: must not be written
    dbg.wait_command(err);
    dbg.dm_write(dbg.RegAbstractCs, 32'h0000_0500);  // bits 0 and 2: cmderr stays 2
    dbg.wait_command(err);
    dbg.dm_write(dbg.RegAbstractCs, 32'h0000_0200);
    dbg.wait_command(err);
    drpt.check(err == 3'd0, $sformatf("cmderr %0d after its clear", err));
    dbg.reg_read(16'h1008, value);
    drpt.check(value == dbg.view.spike_gpr(h, 8), $sformatf(
               "s0 %h: written by a command issued with cmderr set", value));
    // writes read back and restored
    modify_and_restore(h);
    dbg.reg_write(16'h0300, 32'h0002_1888);  // mstatus: MPRV, MPP = M, MPIE, MIE
    dbg.reg_read(16'h0300, value);
    dbg.reg_write(16'h0300, 32'h0000_0888);  // MPP = 01 becomes U
    dbg.reg_read(16'h0300, value);
    dbg.reg_write(16'h0300, 32'h0);
    dbg.reg_read(16'h0300, value);
    dbg.reg_write(16'h07B0, (DcsrBase & ~32'h3) | 32'h0000_8001);  // ebreakm, prv 01 becomes U
    dbg.reg_read(16'h07B0, value);
    dbg.reg_write(16'h07B0, DcsrBase);
    dbg.reg_read(16'h07B0, value);
    dbg.reg_write(16'h07B1, loop_pc[h] + 32'h10);
    dbg.reg_read(16'h07B1, value);
    drpt.check(value == loop_pc[h] + 32'h10, $sformatf("dpc reads %h after a write", value));
    dbg.reg_write(16'h07B1, dbg.view.next_pc(h));
    dbg.view.restored(h);
    dbg.reg_read(16'h07B1, value);
    dbg.reg_read(16'h0300, value);
    dbg.resume(h, ok);
    env.wait_cores();
    finish_debug();
  endtask
endclass
