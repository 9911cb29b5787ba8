// top_test_rec_wfi_replay: a WFI in the re-executed stream before its last logged access (rapid
// recovery document, Replay and WFI during the replay: the main slot sleeping while entries
// remain to replay is a replay fault in the next cycle; the interrupt masks stay on for the
// whole replay). Pair 0 (+rec_groups=1 at flow-offload) runs top_rec_wfi.S (top_rec_work.S and a
// sled of WFI instructions filling one 4 KiB page). While the main core runs the loop, a
// helper's output bundle is upset for one cycle in the cycle t after the main slot was granted
// an uncancelled access (so the log holds it at the release), and in cycle t + 4, after check
// beat 1 has read the PC word, the data bits of the frozen set's PC word that move the PC into
// the sled's page (and bit 1, for a PC that is not a multiple of 4) are inverted: the check
// has passed, the restore reads the data bits without a decoder (Check with in-place
// correction), so the restored PC lies in the sled with every register as Spike has it, and
// nothing detects the difference: the re-executed
// stream is a WFI with no interrupt pending, before any logged access. The recovery model
// expects a replay fault in the cycle after the main slot sleeps (the tracker's input), a
// restart held at once, and, as every restart replays a state in the sled (the set takes the
// WFI's commit), the group held after MaxRestarts = 3 restarts (FaultReplay each time,
// GROUP_CAUSE FaultReplay, RESTARTS 3, RecHeld). Checks: the recovery model and tracker every
// cycle, the restored state (first release: the sled PC and Spike's registers; each restart: a
// PC in the sled and the same registers), the fault log, the recovery page, and the other
// cores' programs, memory image and accesses as in top_test_recovery.
class top_test_rec_wfi_replay extends top_test_recovery;
  logic [31:0] sled_lo;
  logic [31:0] sled_hi;
  logic [31:0] pc_mask;
  logic [31:0] pc_target;  // the restored PC the upset gives
  logic [31:0] first_regs[32];
  int unsigned releases;
  bit          armed;

  function new(top_cfg cfg);
    super.new(cfg);
    releases = 0;
    armed    = 1'b0;
    pc_mask  = '0;
  endfunction

  // Every release of pair 0 after the PC upset: the restored state, and the members' monitors
  // stop comparing (the stream in the sled is not Spike's).
  virtual function void after_release(int unsigned k);
    if (k != 0 || !armed) return;
    releases++;
    if (releases == 1) begin
      grpt.check(rtrack[0].log_entries > 0, "the replay log is empty at the release");
      grpt.check(rtrack[0].got_pc === pc_target, $sformatf(
                 "restored pc %h, expected Spike's with the upset bits %h: %h", rtrack[0].got_pc,
                 pc_mask, pc_target));
      for (int r = 1; r < 32; r++) begin
        first_regs[r] = rtrack[0].got_regs[r];
        grpt.check(rtrack[0].got_regs[r] === rtrack[0].want_regs[r], $sformatf(
                   "restored x%0d = %h, Spike holds %h", r, rtrack[0].got_regs[r],
                   rtrack[0].want_regs[r]));
      end
    end else begin
      grpt.check(rtrack[0].got_pc >= sled_lo && rtrack[0].got_pc < sled_hi &&
                 rtrack[0].got_pc[1:0] == 2'b00, $sformatf(
                 "restart %0d: restored pc %h outside the sled", releases - 1, rtrack[0].got_pc));
      for (int r = 1; r < 32; r++) begin
        grpt.check(rtrack[0].got_regs[r] === first_regs[r], $sformatf(
                   "restart %0d: restored x%0d = %h, the first restore wrote %h", releases - 1, r,
                   rtrack[0].got_regs[r], first_regs[r]));
      end
    end
    for (int unsigned m = 0; m < 2; m++) begin
      int unsigned c;
      c                    = pair_member(0, m);
      ends[c]              = 1'b0;
      env.mon[c].tentative = 1'b0;
      env.mon[c].first_bad = -1;
      env.mon[c].done      = 1'b1;
    end
  endfunction

  // The recovery page of pair 0 held after the restarts, against the model: GROUP_STATE's STATE
  // and RESTARTS (REPLAYING is left out: the document does not say whether a group held with
  // entries left to replay still reads it), GROUP_CAUSE, the counts and STATUS.
  task check_held_regs();
    logic [31:0] value;
    logic [ 1:0] resp;
    logic [31:0] want;
    logic [ 1:0] st;
    env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h010), value, resp);
    want = rmodel.group_state(0, 1'b0);
    grpt.check(resp === 2'b00 && (value & 32'h0001_3007) === (want & 32'h0001_3007), $sformatf(
               "GROUP_STATE[0] %h, the model's %h (fields 16, 13:12, 2:0)", value, want));
    env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h020), value, resp);
    want = rmodel.group_cause(0);
    grpt.check(resp === 2'b00 && value === want, $sformatf("GROUP_CAUSE[0] %h, the model's %h",
                                                         value, want));
    env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h030), value, resp);
    grpt.check(resp === 2'b00 && value === rmodel.corr_count(0), $sformatf(
               "CORR_COUNT[0] %h, the model's %h", value, rmodel.corr_count(0)));
    env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h040), value, resp);
    grpt.check(resp === 2'b00 && value === rmodel.uncorr_count(0), $sformatf(
               "UNCORR_COUNT[0] %h, the model's %h", value, rmodel.uncorr_count(0)));
    env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h054), value, resp);
    st = rmodel.status(0);
    grpt.check(resp === 2'b00 && value[0] === st[0] && value[8] === st[1], $sformatf(
               "recovery STATUS %h, the model's DONE %b UNCORR %b for group 0", value, st[0],
               st[1]));
  endtask

  virtual task body();
    int unsigned s;
    int unsigned waited;
    bit          granted;
    longint      t;
    logic [31:0] target;
    dl_hmr_pkg::core_out_t mask;
    fork
      model_run();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    for (int unsigned c = 0; c < n; c++) begin
      loop_lo[c] = env.prog_symbol(c, "tb_rec_loop");
      loop_hi[c] = env.prog_symbol(c, "tb_rec_loop_end");
    end
    sled_lo = env.prog_symbol(0, "tb_wfi_sled");
    sled_hi = env.prog_symbol(0, "tb_wfi_sled_end");
    set_modes();
    env.boot();
    s      = pair_member(0, 0);
    waited = 0;
    while (!in_loop(
        0
    ) && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(in_loop(0), "pair 0 never ran its loop");
    repeat ($urandom_range(200, 20)) @(posedge env.ctrl.clk_core_i);
    // a grant seen after an edge; the force request made then is served at the next edge (t)
    granted = 1'b0;
    waited  = 0;
    while (!granted && waited < 2000) begin
      @(posedge env.ctrl.clk_core_i);
      #0.4;
      waited++;
      granted = inj.slot_out[s].data_req_valid === 1'b1 && inj.slot_in[s].data_gnt === 1'b1 &&
                inj.slot_out[s].data_cancel !== 1'b1;
    end
    grpt.check(granted, "no uncancelled grant at pair 0's main slot");
    mark_upset(0, 1'b0, env.ctrl.cycle);
    mask = '0;
    mask.backup.next_pc[$urandom_range(31, 1)] = 1'b1;
    inj.force_done                            = 1'b0;
    inj.force_mask                            = mask;
    inj.force_need_data                       = 1'b0;
    inj.force_need_fetch                      = 1'b0;
    inj.force_req[pair_member(0, 1)]          = 1'b1;
    // the force is served at the next edge (cycle t); the backup request made after the edge
    // of t + 3 is served at the edge of t + 4
    repeat (4) @(posedge env.ctrl.clk_core_i);
    #0.25;
    t = inj.force_cycle;
    grpt.check(inj.force_done && rtrack[0].active && env.ctrl.cycle == t + 3, $sformatf(
               "the trigger at %0d (served %0d, sequence %0d), now %0d", t, inj.force_done,
               rtrack[0].active, env.ctrl.cycle));
    pc_mask = ((rtrack[0].want_pc ^ sled_lo) & 32'hFFFF_F000) |
              (rtrack[0].want_pc[1] ? 32'h2 : 32'h0);
    target  = rtrack[0].want_pc ^ pc_mask;
    pc_target = target;
    grpt.check(target >= sled_lo && target < sled_hi, $sformatf(
               "pc %h with the upset bits lands at %h, outside the sled %h .. %h",
               rtrack[0].want_pc, target, sled_lo, sled_hi));
    rtrack[0].restore_free = 1'b1;
    armed                  = 1'b1;
    inj.bk_done            = 1'b0;
    inj.bk_word            = 31;
    inj.bk_mask            = 64'(pc_mask);
    inj.bk_req[0]          = 1'b1;
    @(posedge env.ctrl.clk_core_i);
    #0.25;
    inj.bk_req[0] = 1'b0;
    grpt.check(inj.bk_done && inj.bk_cycle == t + 4, $sformatf(
               "PC word upset served %0d in cycle %0d, expected %0d", inj.bk_done, inj.bk_cycle,
               t + 4));
    $display("[cycle %0d] PC word of the frozen set upset: %h -> %h", inj.bk_cycle,
             rtrack[0].want_pc, target);
    done_upsets++;
    // the first recovery, the replay fault of each sleep, the restarts, the held state
    waited = 0;
    while (!rtrack[0].held_forever && waited < 8000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(rtrack[0].held_forever, "pair 0 not held after the replay faults (model)");
    begin
      logic [31:0] st;
      st = rmodel.group_state(0, 1'b0);
      grpt.check(rtrack[0].replay_faults == 4 && st[13:12] == 2'd3, $sformatf(
                 "%0d replay faults and %0d restarts, expected 4 and 3", rtrack[0].replay_faults,
                 st[13:12]));
    end
    hold_group(0);
    wait_ends();
    end_run();
    check_held_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
