// top_test_debug_cov: debug module cases that the other debug tests leave out (the debug module
// document), on the bench of top_test_debug_group (pair 0 and, where it exists, the last pair
// formed before the cores start; every core runs top_debug.S; the redundancy unit's per-cycle
// model on; every register read compared with the debug module's model):
//   * a resume request to a nonexistent hart and to a helper has no effect (the group keeps
//     running, dmstatus as the model has it);
//   * on a halted independent hart, register commands with write = 1 that must not write:
//     transfer = 0 (checks only, cmderr 0), aarsize 3 and postexec (cmderr 2), f0 (regno
//     0x1020, cmderr 3); the register named reads Spike's value after them;
//   * both triggers programmed with execute, store and load matches on an address no program
//     uses (a hole), then switched off (tdata1 = type only), read back as written;
//   * haltreq with resumereq for a halted pair acts as a halt (the group stays halted);
// then the group round of top_test_debug_group for every group (helper unavailable, the group's
// halt, registers, one step, resume) and the grouping tests' end checks.
class top_test_debug_cov extends top_test_debug_group;
  localparam logic [31:0] TrigAddr = 32'h0800_0000;
  localparam logic [31:0] McontrolOff = 32'h2000_0000;
  // type 2, dmode, action 1, m, u and execute, store, load (as top_test_debug_trigger and
  // top_test_debug_watch set them)
  localparam logic [31:0] Matches[3] = '{32'h2800_104C, 32'h2800_104A, 32'h2800_1049};

  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  // Requests that must change nothing: resume to a nonexistent hart and to helper hp of main m.
  task absent_requests(int unsigned m, int unsigned hp);
    logic [31:0] value;
    dbg.dm_write(dbg.RegDmControl, dbg.DmResumeReq | dbg.DmActive | (32'(n) << 16));
    dbg.dm_write(dbg.RegDmControl, dbg.DmActive | (32'(n) << 16));
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.dm_write(dbg.RegDmControl, dbg.DmResumeReq | dbg.DmActive | (32'(hp) << 16));
    dbg.dm_write(dbg.RegDmControl, dbg.DmActive | (32'(hp) << 16));
    dbg.dm_read(dbg.RegDmStatus, value);
    check_members(m, 1'b0);
  endtask

  // Commands with write = 1 that write nothing, and the triggers, on halted independent hart h.
  task independent_hart(int unsigned h);
    logic [31:0] value;
    logic [ 2:0] err;
    bit          ok;
    dbg.halt(h, ok);
    if (!ok) return;
    dbg.dm_write(dbg.RegData0, 32'h0BAD_F00D);
    dbg.command(32'h0021_1005, err);  // transfer = 0, write = 1: checks only
    dbg.command(32'h0033_1005, err, 3'd2);  // aarsize 3
    dbg.command(32'h0027_1005, err, 3'd2);  // postexec
    dbg.reg_write(16'h1020, 32'h1, 3'd3);  // f0
    dbg.reg_read(16'h1005, value);
    drpt.check(value == dbg.view.spike_gpr(h, 5), $sformatf(
               "hart %0d: t0 %h after commands that write nothing, Spike's %h", h, value,
               dbg.view.spike_gpr(h, 5)));
    for (int unsigned t = 0; t < 2; t++) begin
      dbg.reg_write(16'h07A0, 32'(t));
      dbg.reg_write(16'h07A2, TrigAddr);
      foreach (Matches[i]) begin
        dbg.reg_write(16'h07A1, Matches[i]);
        dbg.reg_read(16'h07A1, value);
      end
      dbg.reg_write(16'h07A1, McontrolOff);
      dbg.reg_read(16'h07A1, value);
    end
    dbg.reg_write(16'h07A0, 32'h0);
    dbg.resume(h, ok);
  endtask

  // haltreq with resumereq for the halted group of main m: it stays halted.
  task halt_with_resume(int unsigned m);
    logic [31:0] value;
    bit          ok;
    dbg.halt(m, ok);
    if (!ok) return;
    dbg.dm_write(dbg.RegDmControl, dbg.DmHaltReq | dbg.DmResumeReq | dbg.DmActive |
                 (32'(m) << 16));
    repeat (100) @(posedge env.ctrl.clk_core_i);
    dbg.dm_read(dbg.RegDmStatus, value);
    drpt.check(value[9], $sformatf("group %0d not halted after haltreq with resumereq", m));
    dbg.dm_write(dbg.RegDmControl, dbg.DmActive | (32'(m) << 16));
    check_members(m, 1'b1);
    dbg.resume(m, ok);
    check_members(m, 1'b0);
  endtask

  virtual task body();
    fault_rec_t  none[$];
    int unsigned hp;
    int unsigned h;
    fork
      model_run();
    join_none
    dbg.start();
    set_modes();
    env.boot();
    wait_started(50);
    dbg.activate();
    hp = 0;
    h  = 0;
    for (int unsigned c = n; c > 0; c--) begin
      if (member_of(c - 1, 0) && helper[c-1]) hp = c - 1;
      if (!grouped[c-1]) h = c - 1;
    end
    absent_requests(0, hp);
    independent_hart(h);
    halt_with_resume(0);
    for (int unsigned m = 0; m < n; m++) begin
      if (grouped[m] && !helper[m]) group_round(m);
    end
    wait_ends();
    end_run();
    grpt.check(mismatch_cycles == 0, $sformatf(
               "%0d cycles with differing bundles in a group", mismatch_cycles));
    grpt.check(events.size() == 0, $sformatf("%0d fault events", events.size()));
    check_log(none);
    $display("%s", dbg.stats());
    finish();
  endtask
endclass
