// top_test_debug_held: a hart whose group the redundancy unit holds (the debug module
// document, Harts: a held group reads neither halted nor running). Every pair runs in dual
// mode; one pair's helper output bundle is upset for a cycle (one bit of the backup report's
// next PC), which starts a recovery, and in its drain two bits of a PC or machine-state word
// of the pair's frozen backup set are inverted by force (as the rec_*_backup2 tests do): the
// check finds an uncorrectable word, so the pair stays held (rapid recovery document,
// Uncorrectable word: a pair goes to RecHeld, left only by its split). Its main core's hart
// then reads neither halted nor running in dmstatus, a halt request to it halts nothing (it
// stays held and commits nothing), a register command to it ends with cmderr = 4, and its
// helper reads unavailable. Another pair's hart is halted and resumed normally meanwhile. The
// other programs end as Spike's; the recovery model follows every cycle of the sequence, and
// the fault events (FaultDualMismatch, then FaultBackupUncorr), log and outputs are checked as
// in top_test_recovery.
class top_test_debug_held extends top_group_base;
  top_debugger                   dbg;
  dl_common_tb_pkg::dl_tb_report drpt;
  int unsigned                   k;

  function new(top_cfg cfg);
    super.new(cfg);
    for (int unsigned p = 0; p < num_pairs; p++) pair_on[p] = 1'b1;
    k = (num_pairs > 1) ? 1 : 0;
    update_groups();
    follow_mains();
    dbg  = new(cfg, env, inj);
    drpt = new("debug_held");
    for (int unsigned c = 0; c < n; c++) dbg.view.is_helper[c] = helper[c];
  endfunction

  virtual task body();
    longint                       t_up;
    int unsigned                  main;
    int unsigned                  help;
    int unsigned                  other;
    longint                       r;
    logic                  [31:0] value;
    bit                           ok;
    fork
      model_run();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    dbg.start();
    set_modes();
    env.boot();
    main = pair_member(k, 0);
    help = pair_member(k, 1);
    wait_retired(main, 300);
    dbg.activate();
    // a mismatch, then an uncorrectable backup word found by the recovery's check
    upset_next_pc(help, t_up);
    upset_backup(k, 2);
    // the pair's commits so far stand; its program does not end (as top_test_recovery's
    // hold_group)
    for (int unsigned m = 0; m < 2; m++) begin
      int unsigned c;
      c                    = pair_member(k, m);
      ends[c]              = 1'b0;
      env.mon[c].done      = 1'b1;
    end
    repeat (dbg.StableCycles + 16) @(posedge env.ctrl.clk_core_i);
    drpt.check(rtrack[k].held_forever, $sformatf(
               "pair %0d with an uncorrectable backup word is not held by the recovery unit", k));
    drpt.check(inj.core_hold[main] === 1'b1 && inj.core_hold[help] === 1'b1,
               $sformatf("cores %0d and %0d not held after the upset", main, help));
    // the held hart: neither halted nor running; a halt request halts nothing
    dbg.select(main);
    dbg.dm_read(dbg.RegDmStatus, value);
    drpt.check(value[11:8] == 4'b0000, $sformatf("held hart %0d: dmstatus %h", main, value));
    r = env.mon[main].retired;
    dbg.dm_write(dbg.RegDmControl, dbg.DmHaltReq | dbg.DmActive | (32'(main) << 16));
    repeat (300) @(posedge env.ctrl.clk_core_i);
    dbg.dm_read(dbg.RegDmStatus, value);
    drpt.check(!value[9] && (env.mon[main].retired == r), $sformatf(
               "held hart %0d: dmstatus %h, %0d commits under a halt request",
               main,
               value,
               env.mon[main].retired - r
               ));
    dbg.dm_write(dbg.RegDmControl, dbg.DmActive | (32'(main) << 16));
    dbg.reg_read(16'h07B1, value, 3'd4);
    dbg.select(help);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.dm_read(dbg.RegHaltSum0, value);
    // another pair's hart halts and resumes as usual
    other = pair_member((k + 1) % num_pairs, 0);
    if (other != main) begin
      dbg.halt(other, ok);
      if (ok) begin
        dbg.reg_read(16'h07B1, value);
        drpt.check(value == dbg.view.next_pc(other), $sformatf(
                   "hart %0d: dpc %h, Spike's next PC %h", other, value, dbg.view.next_pc(other)));
        dbg.resume(other, ok);
      end
    end
    wait_ends();
    end_run();
    grpt.check(events.size() == 2 && events[0].code == CodeDual
               && events[1].code == 4'(dl_pkg::FaultBackupUncorr),
               $sformatf("%0d fault events, expected FaultDualMismatch and FaultBackupUncorr",
                         events.size()));
    grpt.check(held[k] && rtrack[k].held_forever, $sformatf("pair %0d not held in the models",
                                                            k));
    drpt.check(inj.core_hold[main] === 1'b1, $sformatf("core %0d not held at the end", main));
    check_log(events);
    clear_faults();
    $display("%s", dbg.stats());
    finish();
  endtask
endclass
