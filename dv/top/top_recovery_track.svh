// top_recovery_track: the test bench's view of one group slot's rapid recovery (architecture,
// Commit, backup and rollback; unit interfaces, Redundancy and recovery; rapid recovery unit
// document), written from those documents.
// Every cycle of an active group, step() runs the recovery controller model (C++ over DPI,
// top_recovery_model) on what the test bench itself observed: the members' bundles differ
// (mismatch, from the boundary model's own compare), two members differ (no majority), the
// accesses the main slot has forwarded without their response (counted at the slot), the log
// replaying after a release (counted here), RESYNC writes and backup-word upsets the test made.
// The model's hold (of the group, or of an outvoted triple member alone), clear, restore beats
// and release are compared with the cores' hold, clear and restore ports in the same cycle; a
// member held alone commits nothing and receives no fetch or data response, and while the
// model quiesces a triple's majority no new access of the main slot is granted. An access
// outside the scratchpad granted to the group in the trigger cycle of a triple whose majority
// stands is deferred (rapid recovery document, When the hold starts): it stays outstanding for
// the group, leaves the slot only on the software path, and its answer reaches the group only
// once the group is held or in the software wait. The model's fault events are handed to the
// boundary model.
// A sequence freezes the backup set before the report of its trigger cycle t, so the state the
// rollback restores is the state after the commits of cycle t - 2 with the core's registered
// backup report (cycle t - 1 while the report is combinational; the test bench takes the
// registered form once a report carries mem_retire). Restore writes come only while held and
// after a clear, bit-identical to every member; beat k writes x(2k + 1) and x(2k + 2) (beat 15
// x31 only), beat 0 the machine state and the PC; together they write every register with the
// value Spike's run holds there at the rollback point and the PC of Spike's next record. At
// the release the members' commit monitors go back to the rollback record. The replay log
// holds the accesses that left the group after the rollback point: the accesses the slot sent
// minus the memory instructions of Spike's records before it (each sends exactly one, once).
// The figure of a recovery: cycles from the mismatch to the resumed fetch, the main slot's first
// fetch request of the restored PC's block after the release.
// Replay compare (rapid recovery document, Replay): the entries at a release are the requests of
// the last accesses the main slot forwarded uncancelled; every uncancelled replay grant is
// compared with its entry (address, write flag, byte enables, write data, AMO), and a difference
// is a replay fault that the model takes in the next cycle (the compare ends in a flop), as a
// trigger while the log replays. Backup-word upsets made outside a sequence stay in the set
// until an accepted report rewrites the word (writing, rapid recovery document: every PC and
// machine-state word each cycle, a register word when the report writes its register); those
// still there at a trigger are read by that sequence's check. A RESYNC write takes effect in
// the cycle after the recovery page accepts it (resync_at, set by the test). The main slot
// sleeping (sleep without wake) while entries remain to replay is a replay fault in the next
// cycle too (rapid recovery document, WFI during the replay). A restart while the log replays
// whose trigger is one outvoted member leaves the majority replaying (quiesced, the log not
// restarted until the next release); nothing is deferred while the log replays.
// Software re-synchronization: the member hold is not set in RecSwReload (the model), and the
// main slot's interrupts and debug halt request are masked there (checked here).
class top_recovery_track;
  localparam int unsigned ReplayEntries = 4;
  localparam int unsigned RestoreBeats = 16;

  dl_common_tb_pkg::dl_tb_report rpt;
  top_recovery_model model;
  int unsigned group;
  int unsigned main_core;
  logic [7:0] members;
  bit active;
  bit held_forever;
  bit sw_wait;
  logic [31:0] skip_lo;  // the main core's scoreboard skip range
  logic [31:0] skip_hi;
  longint t_mismatch;
  int unsigned rollback_idx;
  longint rollback_cycle;  // the last cycle whose commits the rollback point holds
  logic [31:0] want_regs[32];
  logic [31:0] want_pc;
  // restore seen since the last clear
  longint clear_cycle;
  int unsigned clears;
  logic [31:0] rf_seen;
  logic [31:0] got_regs[32];
  bit pc_seen;
  logic [31:0] got_pc;
  bit csr_seen;
  longint last_csr_cycle;
  longint release_cycle;
  longint model_release;
  bit want_fetch;
  // the main slot's data port: forwarded accesses without their response, the replay log
  int outstanding;
  int unsigned log_entries;
  int unsigned replayed;
  bit replaying;
  bit replay_rsp_next;
  int cur_beat;  // the model's restore beat in the last cycle, or -1
  // inputs of the next model step that the test sets
  bit resync_req;
  longint resync_at;  // the cycle in which a RESYNC write takes effect, or -1
  // the replay log's entries: requests of the forwarded, uncancelled accesses (newest last),
  // the entries at the last release (oldest first), a replay fault for the next step
  dl_pkg::dl_data_req_t fwd_hist[$];
  dl_pkg::dl_data_req_t log_req[$];
  bit replay_fault_next;
  int unsigned replay_faults;
  // backup-word upsets outside a sequence: word, bits inverted, cycle; still in the set
  int unsigned pend_word[$];
  int unsigned pend_bits[$];
  longint pend_cycle[$];
  int unsigned pend_rewritten;
  int unsigned pend_checked;
  // the report of the last cycle: accepted, and the registers it writes
  bit prev_accept;
  logic [1:0] prev_rf_we;
  logic [1:0][4:0] prev_rf_waddr;
  // the restore is checked for completeness only (a test that made the restored state differ
  // from Spike's on purpose checks it itself from got_regs and got_pc)
  bit restore_free;
  int upset_corr;
  int upset_uncorr;
  // results
  int unsigned recoveries;
  int unsigned restarts;
  // cycles in which the model held a member alone / quiesced the majority (the checks ran)
  int unsigned alone_cycles;
  int unsigned quiesce_cycles;
  // a deferred access not yet answered to the group, and the deferred accesses seen
  bit deferred;
  int unsigned deferred_count;
  int unsigned model_events[$];
  longint latency[$];
  bit outstanding_at[$];
  bit triple_at[$];
  // software re-synchronization (sw_inputs, sw_follow): an SP[group] store of the main slot
  // granted and not yet accepted by the register bus (1 non-zero, 2 zero), the cycles of the
  // reload's clear and of its end, the reloads completed
  int unsigned sw_sp_pending;
  int unsigned sw_sp_accepted;
  longint sw_clear_cycle;
  longint sw_release_cycle;
  int unsigned sw_reloads;
  // the core's backup report is registered (it carries mem_retire)
  static bit registered_report = 1'b0;
  // the scratchpad's size (architecture, Address map: the scratchpad from SpmBase)
  static int unsigned spm_bytes = 0;

  function new(int unsigned group, dl_common_tb_pkg::dl_tb_report rpt, top_recovery_model model);
    this.group      = group;
    this.rpt        = rpt;
    this.model      = model;
    active          = 1'b0;
    held_forever    = 1'b0;
    sw_wait         = 1'b0;
    recoveries      = 0;
    restarts        = 0;
    alone_cycles    = 0;
    quiesce_cycles  = 0;
    deferred        = 1'b0;
    deferred_count  = 0;
    want_fetch      = 1'b0;
    outstanding     = 0;
    log_entries     = 0;
    replayed        = 0;
    replaying       = 1'b0;
    replay_rsp_next = 1'b0;
    cur_beat        = -1;
    resync_req      = 1'b0;
    resync_at       = -1;
    upset_corr      = 0;
    upset_uncorr    = 0;
    model_release   = -1;
    sw_sp_pending   = 0;
    sw_sp_accepted  = 0;
    sw_clear_cycle  = -1;
    sw_release_cycle = -1;
    sw_reloads      = 0;
    replay_fault_next = 1'b0;
    replay_faults   = 0;
    pend_rewritten  = 0;
    pend_checked    = 0;
    prev_accept     = 1'b0;
    prev_rf_we      = '0;
    prev_rf_waddr   = '0;
    restore_free    = 1'b0;
  endfunction

  // The software re-synchronization's inputs of the model (rapid recovery document, Sequence
  // controller, RecSwWait and RecSwReload), from what the main slot m0 does: its store to
  // SP[group] (core view PeriphBase + PageHmr page + 0x080 + 4 group), taken when the register
  // bus accepts it (register accesses are issued alone, so the next acceptance at the slot is
  // that store's); the main slot sleeping with no wake.
  function void sw_inputs(virtual top_inject_if inj, int unsigned m0,
                          ref top_recovery_model::in_t in);
    logic [31:0] sp_addr;
    sp_addr = dl_pkg::PeriphBase + (32'(dl_pkg::PageHmr) << 12) + 32'h080 + 32'(4 * group);
    if (!sw_wait) return;
    // the register target takes the write one cycle after the slot's register request
    if (sw_sp_accepted != 0) begin
      in.sp_nonzero  = sw_sp_accepted == 1;
      in.sp_zero     = sw_sp_accepted == 2;
      sw_sp_accepted = 0;
    end
    if (inj.reg_req_valid[m0] === 1'b1 && inj.reg_req_ready[m0] === 1'b1 && sw_sp_pending != 0)
    begin
      sw_sp_accepted = sw_sp_pending;
      sw_sp_pending  = 0;
    end
    if (inj.slot_out[m0].data_req_valid === 1'b1 && inj.slot_in[m0].data_gnt === 1'b1 &&
        inj.slot_out[m0].data_cancel !== 1'b1 && inj.slot_out[m0].data_req.we === 1'b1 &&
        inj.slot_out[m0].data_req.addr === sp_addr) begin
      sw_sp_pending = (inj.slot_out[m0].data_req.wdata != '0) ? 1 : 2;
    end
    in.asleep_idle = inj.slot_out[m0].sleep === 1'b1 && inj.slot_out[m0].wake !== 1'b1;
  endfunction

  // The software path after the model's step: the reload's clear (every member cleared once,
  // compared with the model in compare) and its end (SP[group] written 0: the model's release
  // out of RecSwReload), after which the group runs as one again.
  function void sw_follow(longint cyc, top_recovery_model::out_t out);
    if (!sw_wait) return;
    if (out.clear) begin
      rpt.check(sw_clear_cycle < 0, $sformatf("group %0d: a second clear in one software reload",
                                             group));
      sw_clear_cycle = cyc;
      $display("[cycle %0d] group %0d cleared for its software reload", cyc, group);
    end
    if (out.released && out.state == 5) begin
      rpt.check(sw_clear_cycle >= 0, $sformatf("group %0d: software reload ended without a clear",
                                              group));
      sw_wait          = 1'b0;
      sw_release_cycle = cyc;
      sw_reloads++;
      $display("[cycle %0d] group %0d: software re-synchronization ended (SP written 0)", cyc,
               group);
    end
  endfunction

  // Two data requests are the same access for the replay compare.
  static function bit same_access(dl_pkg::dl_data_req_t a, dl_pkg::dl_data_req_t b);
    return a.addr === b.addr && a.we === b.we && a.be === b.be && a.wdata === b.wdata &&
           a.amo === b.amo;
  endfunction

  // A backup-word upset made by the test in cycle cyc (outside a sequence, or in one).
  function void upset_word(int unsigned word, int unsigned bits, longint cyc);
    pend_word.push_back(word);
    pend_bits.push_back(bits);
    pend_cycle.push_back(cyc);
  endfunction

  // The write of the last cycle's report at the end of cycle cyc: an accepted report rewrites
  // the PC and machine-state words and the words of the registers it writes.
  function void rewrite_pending(longint cyc);
    int unsigned keep_w[$];
    int unsigned keep_b[$];
    longint      keep_c[$];
    foreach (pend_word[i]) begin
      bit gone;
      gone = 1'b0;
      if (prev_accept && pend_cycle[i] <= cyc) begin
        if (pend_word[i] >= 31) gone = 1'b1;
        for (int w = 0; w < 2; w++) begin
          if (prev_rf_we[w] && prev_rf_waddr[w] != 5'd0 &&
              pend_word[i] == 32'(prev_rf_waddr[w]) - 1) begin
            gone = 1'b1;
          end
        end
      end
      if (gone) begin
        pend_rewritten++;
        $display("[cycle %0d] group %0d: upset backup word %0d rewritten by a report", cyc, group,
                 pend_word[i]);
      end else begin
        keep_w.push_back(pend_word[i]);
        keep_b.push_back(pend_bits[i]);
        keep_c.push_back(pend_cycle[i]);
      end
    end
    pend_word  = keep_w;
    pend_bits  = keep_b;
    pend_cycle = keep_c;
  endfunction

  // The upset words still in the set at a trigger: the sequence's check reads them.
  function void pending_to_check(longint cyc);
    int corr;
    int uncorr;
    corr   = 0;
    uncorr = 0;
    foreach (pend_word[i]) begin
      if (pend_bits[i] > 1) uncorr++;
      else corr++;
      pend_checked++;
      $display("[cycle %0d] group %0d: upset backup word %0d (%0d bits) for the check", cyc, group,
               pend_word[i], pend_bits[i]);
    end
    if (corr != 0 || uncorr != 0) model.upset_words(group, corr, uncorr);
    pend_word.delete();
    pend_bits.delete();
    pend_cycle.delete();
  endfunction

  // Spike's architectural registers before record idx of a program's trace (crt0 writes every
  // register first, so every register is defined once the program runs).
  static function void spike_regs(dl_core_scoreboard sb, int unsigned idx,
                                  output logic [31:0] regs[32]);
    foreach (regs[r]) regs[r] = '0;
    for (int unsigned i = 0; i < idx && i < sb.expected.size(); i++) begin
      if (!sb.expected[i].trap && sb.expected[i].rd_we && sb.expected[i].rd != 0) begin
        regs[sb.expected[i].rd] = sb.expected[i].rd_wdata;
      end
    end
  endfunction

  // Memory instructions (loads, stores, AMOs, LR/SC, compressed loads and stores) among Spike's
  // records before idx: each sent exactly one access out of the group.
  static function int unsigned spike_accesses_before(dl_core_scoreboard sb, int unsigned idx);
    int unsigned cnt;
    cnt = 0;
    for (int unsigned i = 0; i < idx && i < sb.expected.size(); i++) begin
      if (sb.expected[i].trap) continue;
      if (top_core_monitor::is_mem_insn(sb.expected[i].insn)) cnt++;
    end
    return cnt;
  endfunction

  static function bit in_spm(logic [31:0] addr);
    return addr >= dl_pkg::SpmBase && addr < dl_pkg::SpmBase + spm_bytes;
  endfunction

  // A sequence started by the trigger of cycle cyc in the group whose main core's monitor is
  // mon. A restart (a second trigger) keeps the frozen rollback point, except after the
  // release, where the backup set has taken the reports checked since.
  function void start(longint cyc, int unsigned main_core, logic [7:0] members,
                      top_core_monitor mon, bit outstanding_access, bit is_triple);
    if (active) begin
      restarts++;
      $display("[cycle %0d] recovery of group %0d restarts", cyc, group);
      return;
    end
    this.main_core = main_core;
    this.members   = members;
    active         = 1'b1;
    t_mismatch     = cyc;
    rollback_cycle = cyc - (registered_report ? 2 : 1);
    rollback_idx   = mon.index_at(rollback_cycle);
    skip_lo        = mon.sb.skip_lo;
    skip_hi        = mon.sb.skip_hi;
    spike_regs(mon.sb, rollback_idx, want_regs);
    want_pc       = (rollback_idx < mon.sb.expected.size()) ? mon.sb.expected[rollback_idx].pc : '0;
    clears        = 0;
    clear_cycle   = -1;
    release_cycle = -1;
    model_release = -1;
    want_fetch    = 1'b0;
    outstanding_at.push_back(outstanding_access);
    triple_at.push_back(is_triple);
    restart_restore();
    $display("[cycle %0d] recovery of group %0d: rollback to Spike record %0d, pc %h", cyc, group,
             rollback_idx, want_pc);
  endfunction

  function void restart_restore();
    rf_seen        = '0;
    pc_seen        = 1'b0;
    csr_seen       = 1'b0;
    last_csr_cycle = -1;
  endfunction

  // One cycle of group slot `group` (active in mode 1 dual or 2 triple, main core m0, member
  // mask mmask): steps the model and compares the cores' hold, clear and restore ports with it.
  // mismatch / nomajority: the boundary model's compare of this cycle; acc_pending: the main
  // slot's register-bus or fabric accesses without their response (for the figure's condition).
  // Returns 1 in the cycle in which the model starts a sequence (a trigger).
  // member_flags: bit m = member m differs from the vote (triple).
  function bit step(longint cyc, virtual top_inject_if inj, int unsigned n, int unsigned mode,
                    int unsigned m0, logic [7:0] mmask, bit mismatch, bit nomajority,
                    logic [2:0] member_flags, bit defer, top_core_monitor mon, bit acc_pending);
    top_recovery_model::in_t  in;
    top_recovery_model::out_t out;
    int unsigned              st_after;
    bit                       grant;
    bit                       rsp;
    bit                       started;
    if (inj.core_out[m0].backup.mem_retire === 1'b1) registered_report = 1'b1;
    if (!active) begin
      main_core = m0;
      members   = mmask;
    end
    in.mode         = mode;
    in.mismatch     = mismatch;
    in.nomajority   = nomajority;
    in.member_mismatch = (mode == 2) ? member_flags : 3'b000;
    // a replay fault found in the last cycle's compare: a trigger while the log replays
    in.replay_fault = replay_fault_next;
    in.replaying    = replaying || replay_fault_next;
    if (replay_fault_next) replay_faults++;
    replay_fault_next = 1'b0;
    in.resync       = resync_req || (resync_at == cyc);
    in.lock         = 1'b0;
    in.defer_triple = defer;
    in.sp_nonzero   = 1'b0;
    in.sp_zero      = 1'b0;
    in.asleep_idle  = 1'b0;
    in.outstanding  = outstanding;
    resync_req      = 1'b0;
    sw_inputs(inj, m0, in);
    if (upset_corr != 0 || upset_uncorr != 0) begin
      model.upset_words(group, upset_corr, upset_uncorr);
      upset_corr   = 0;
      upset_uncorr = 0;
    end
    rewrite_pending(cyc);
    model.step(group, in, out);
    cur_beat = out.restore_beat;
    st_after = model.group_state(group, 1'b0) & 7;
    started  = (out.state == 0 || out.state == 3) && st_after == 1;
    // this cycle's report: accepted in idle without a trigger (a pair's check passed), and in
    // the software wait and reload while the triple has a majority (rapid recovery document,
    // Writing); written at the end of the next cycle
    prev_accept = (out.state == 0 && st_after == 0 && !(mode == 1 && mismatch)) ||
                  ((out.state == 4 || out.state == 5) && !nomajority);
    prev_rf_we    = inj.slot_out[m0].backup.rf_we;
    prev_rf_waddr = inj.slot_out[m0].backup.rf_waddr;
    foreach (out.events[i]) model_events.push_back(out.events[i]);
    // the main slot's data port, as the group sees it (slot side of the redundancy unit)
    grant = inj.slot_out[m0].data_req_valid === 1'b1 && inj.slot_in[m0].data_gnt === 1'b1;
    rsp   = inj.slot_in[m0].data_rsp_valid === 1'b1;
    if (rsp && !replay_rsp_next) begin
      // responses come in order: the deferred access, the youngest, is the last one answered
      if (deferred && outstanding == 1) begin
        deferred = 1'b0;
        if (!out.hold && out.state != 4) begin
          rpt.error($sformatf(
                    "cycle %0d: group %0d: the deferred access answered while not held (state %0d)",
                    cyc, group, out.state));
        end
      end
      outstanding--;
    end
    if (rsp && replay_rsp_next) replay_rsp_next = 1'b0;
    // while the log replays nothing is forwarded (rapid recovery document, Replay)
    if (replaying && ((inj.spm_req_valid[m0] === 1'b1 && inj.spm_gnt[m0] === 1'b1) ||
                      (inj.reg_req_valid[m0] === 1'b1 && inj.reg_req_ready[m0] === 1'b1) ||
                      (inj.fab_req_valid[m0] === 1'b1 && inj.fab_gnt[m0] === 1'b1))) begin
      rpt.error($sformatf(
                "cycle %0d: group %0d: an access was forwarded while the log replays %s",
                cyc,
                group,
                $sformatf(
                  "(%0d of %0d entries replayed)", replayed, log_entries
                )
                ));
    end
    if (out.quiesce) quiesce_cycles++;
    if (out.member_hold != 3'b000) alone_cycles++;
    // the main slot's interrupts and debug halt request are masked in RecSwReload (rapid
    // recovery document, Uncorrectable word: after the reload's clear the members' mstatus.MIE
    // and mie differ until the reload writes them)
    if (out.state == 5 &&
        (inj.slot_in[m0].irq !== '0 || inj.slot_in[m0].debug_halt_req !== 1'b0)) begin
      rpt.error($sformatf({"cycle %0d: group %0d: interrupt %h or debug halt %b at the main ",
                           "slot in RecSwReload"}, cyc, group, inj.slot_in[m0].irq,
                          inj.slot_in[m0].debug_halt_req));
    end
    // a quiesced majority: nothing new is forwarded, so the router grants nothing
    if (out.quiesce && !replaying && inj.slot_in[m0].data_gnt === 1'b1) begin
      rpt.error($sformatf("cycle %0d: group %0d: a data access granted while quiesced", cyc,
                          group));
    end
    if (grant && replaying && !out.hold) begin
      // a cancelled replay grant consumes no entry and is not compared
      replay_rsp_next = 1'b1;
      if (inj.slot_out[m0].data_cancel !== 1'b1) begin
        if (replayed < log_req.size() &&
            !same_access(inj.slot_out[m0].data_req, log_req[replayed])) begin
          replay_fault_next = 1'b1;
          $display("[cycle %0d] group %0d: replayed access %0d to %h differs from its entry (%h)",
                   cyc, group, replayed, inj.slot_out[m0].data_req.addr,
                   log_req[replayed].addr);
        end
        replayed++;
      end
      if (replayed >= log_entries) replaying = 1'b0;
    end else if (grant) begin
      outstanding++;
      if (inj.slot_out[m0].data_cancel !== 1'b1) begin
        fwd_hist.push_back(inj.slot_out[m0].data_req);
        if (fwd_hist.size() > 2 * ReplayEntries) void'(fwd_hist.pop_front());
      end
    end
    // the main slot sleeps while entries remain to replay: a replay fault in the next cycle,
    // once (not again while the sequence it starts has not held the group yet)
    if (replaying && !out.hold && inj.slot_out[m0].sleep === 1'b1 &&
        inj.slot_out[m0].wake !== 1'b1 && !in.replay_fault &&
        ((out.state == 0 && st_after == 0) || (out.quiesce && !model.hold_now(group)))) begin
      if (!replay_fault_next) begin
        $display("[cycle %0d] group %0d: the main slot sleeps with %0d of %0d entries replayed",
                 cyc, group, replayed, log_entries);
      end
      replay_fault_next = 1'b1;
    end
    if (started) begin
      // a sequence that holds the group at once ends the replay; a quiesced majority replays on
      if (model.hold_now(group)) replaying = 1'b0;
      if (grant && !active && !in.replaying) begin
        $display("[cycle %0d] group %0d: an access to %h (write %0b) granted in the trigger cycle",
                 cyc, group, inj.slot_out[m0].data_req.addr, inj.slot_out[m0].data_req.we);
        // a triple whose majority stands (not held from the next cycle): an access outside the
        // scratchpad is deferred; a scratchpad access answers in the next cycle as usual
        if (mode == 2 && !model.hold_now(group) && inj.slot_out[m0].data_cancel !== 1'b1 &&
            !in_spm(inj.slot_out[m0].data_req.addr)) begin
          deferred = 1'b1;
          deferred_count++;
          // the deferred access creates no log entry
          if (fwd_hist.size() > 0) void'(fwd_hist.pop_back());
        end
      end
      start(cyc, m0, mmask, mon, acc_pending, mode == 2);
    end
    // a trigger of a sequence (also a restart): its check reads the upset words still there
    if (st_after == 1 && out.state != 1) pending_to_check(cyc);
    if (out.state == 6 && !held_forever) begin
      held_forever = 1'b1;
      $display("[cycle %0d] group %0d held by the recovery unit (model)", cyc, group);
    end
    sw_follow(cyc, out);
    compare(cyc, inj, n, out);
    return started;
  endfunction

  // The cores' recovery ports in this cycle against the model's outputs.
  function void compare(longint cyc, virtual top_inject_if inj, int unsigned n,
                        top_recovery_model::out_t out);
    int unsigned m;
    m = 0;
    for (int unsigned c = 0; c < n; c++) begin
      bit alone;
      if (!members[c]) continue;
      // members in ascending core order: member m of the group
      alone = out.member_hold[m];
      m++;
      if (inj.core_hold[c] !== (out.hold || alone)) begin
        rpt.error($sformatf(
                  "cycle %0d: group %0d: hold of core %0d is %b, the model's %b (state %0d%s)",
                  cyc,
                  group,
                  c,
                  inj.core_hold[c],
                  out.hold || alone,
                  out.state,
                  alone ? ", member held alone" : ""
                  ));
      end
      if (alone && !out.hold) begin
        if (top_vifs::trace[c].trace[0].valid === 1'b1 ||
            top_vifs::trace[c].trace[1].valid === 1'b1) begin
          rpt.error($sformatf("cycle %0d: group %0d: core %0d held alone commits", cyc, group, c));
        end
        if (inj.core_rsp_valid[c] !== 2'b00) begin
          rpt.error($sformatf(
                    "cycle %0d: group %0d: core %0d held alone gets a response (fetch, data %b)",
                    cyc, group, c, inj.core_rsp_valid[c]));
        end
      end
      if (inj.core_clear[c] !== out.clear) begin
        rpt.error($sformatf(
                  "cycle %0d: group %0d: clear of core %0d is %b, the model's %b",
                  cyc,
                  group,
                  c,
                  inj.core_clear[c],
                  out.clear
                  ));
      end
      if (inj.restore_valid[c] !== (out.restore_beat >= 0)) begin
        rpt.error($sformatf(
                  "cycle %0d: group %0d: restore valid of core %0d is %b, model beat %0d",
                  cyc,
                  group,
                  c,
                  inj.restore_valid[c],
                  out.restore_beat
                  ));
      end
    end
    if (out.restore_beat >= 0 && inj.restore_valid[main_core] === 1'b1) begin
      dl_pkg::dl_restore_t r;
      int unsigned         k;
      r = inj.restore[main_core];
      k = out.restore_beat;
      if (r.rf_we[0] !== 1'b1 || 32'(r.rf_waddr[0]) != 2 * k + 1 ||
          r.rf_we[1] !== (k < RestoreBeats - 1) ||
          (k < RestoreBeats - 1 && 32'(r.rf_waddr[1]) != 2 * k + 2) ||
          r.csr_we !== (k == 0) || r.pc_we !== (k == 0)) begin
        rpt.error($sformatf(
                  {
                    "cycle %0d: group %0d: restore beat %0d writes x%0d (%b) x%0d (%b)",
                    " csr %b pc %b"
                  },
                  cyc,
                  group,
                  k,
                  r.rf_waddr[0],
                  r.rf_we[0],
                  r.rf_waddr[1],
                  r.rf_we[1],
                  r.csr_we,
                  r.pc_we
                  ));
      end
    end
    if (out.released) model_release = cyc;
    sample (cyc, inj, n);
  endfunction

  // One cycle of the members' clear and restore inputs (the test bench's view of the core
  // ports).
  function void sample (longint cyc, virtual top_inject_if inj, int unsigned n);
    for (int unsigned c = 0; c < n; c++) begin
      if (!members[c] || c == main_core) continue;
      if (inj.core_clear[c] !== inj.core_clear[main_core]) begin
        rpt.error($sformatf(
                  "cycle %0d: group %0d: clear of core %0d differs from core %0d's",
                  cyc,
                  group,
                  c,
                  main_core
                  ));
      end
      if (inj.restore_valid[c] !== inj.restore_valid[main_core] ||
          (inj.restore_valid[c] === 1'b1 && inj.restore[c] !== inj.restore[main_core])) begin
        rpt.error($sformatf(
                  "cycle %0d: group %0d: restore of core %0d differs from core %0d's",
                  cyc,
                  group,
                  c,
                  main_core
                  ));
      end
    end
    if (!active) begin
      // the software reload's clear is compared with the model (compare); no restore comes
      if ((inj.core_clear[main_core] === 1'b1 && sw_clear_cycle != cyc) ||
          inj.restore_valid[main_core] === 1'b1) begin
        rpt.error($sformatf("cycle %0d: group %0d: clear or restore outside a recovery", cyc, group
                  ));
      end
      // the resumed fetch: the first fetch request of the restored PC's 8-byte block
      if (want_fetch && inj.slot_out[main_core].fetch_req_valid === 1'b1 &&
          inj.slot_out[main_core].fetch_req.addr === {want_pc[31:3], 3'b000}) begin
        latency.push_back(cyc - t_mismatch);
        want_fetch = 1'b0;
        $display("[cycle %0d] group %0d: resumed fetch at %h, %0d cycles after the mismatch", cyc,
                 group, inj.slot_out[main_core].fetch_req.addr, cyc - t_mismatch);
      end
      return;
    end
    if (inj.core_clear[main_core] === 1'b1) begin
      if (inj.core_hold[main_core] !== 1'b1) begin
        rpt.error($sformatf("cycle %0d: group %0d cleared while not held", cyc, group));
      end
      clears++;
      clear_cycle = cyc;
      restart_restore();
    end
    if (inj.restore_valid[main_core] === 1'b1) begin
      dl_pkg::dl_restore_t r;
      r = inj.restore[main_core];
      if (inj.core_hold[main_core] !== 1'b1 || clear_cycle < 0) begin
        rpt.error($sformatf(
                  "cycle %0d: group %0d: restore write while not held or before a clear", cyc, group
                  ));
      end
      for (int w = 0; w < 2; w++) begin
        if (r.rf_we[w]) begin
          rf_seen[r.rf_waddr[w]]  = 1'b1;
          got_regs[r.rf_waddr[w]] = r.rf_wdata[w];
        end
      end
      if (r.pc_we) begin
        pc_seen = 1'b1;
        got_pc  = r.pc;
      end
      if (r.csr_we) begin
        csr_seen       = 1'b1;
        last_csr_cycle = cyc;
      end
    end
  endfunction

  // The release of a running sequence: the members' hold fell (called before the boundary
  // model's checks of the cycle). Returns 1 in that cycle, 2 when the model waits for software
  // re-synchronization (an uncorrectable word in a triple: released without a clear, no
  // rollback), 0 otherwise.
  function int unsigned poll_release(longint cyc, virtual top_inject_if inj);
    if (!active || held_forever) return 0;
    if ((model.group_state(group, 1'b0) & 7) == 4) begin
      active  = 1'b0;
      sw_wait = 1'b1;
      sw_sp_pending  = 0;
      sw_sp_accepted = 0;
      sw_clear_cycle = -1;
      rpt.check(clears == 0, $sformatf("group %0d cleared before its software recovery", group));
      $display("[cycle %0d] group %0d released for software re-synchronization", cyc, group);
      return 2;
    end
    // the model released in the cycle before (the cores' hold is compared with it every cycle)
    if (model_release < 0 || cyc != model_release + 1) return 0;
    finish_recovery(cyc);
    return 1;
  endfunction

  // The release: the restore was complete and held on after the last machine-state write.
  function void finish_recovery(longint cyc);
    bit in_skip;
    active        = 1'b0;
    release_cycle = cyc;
    recoveries++;
    want_fetch = 1'b1;
    rpt.check(clears > 0, $sformatf("group %0d released without a clear", group));
    // a rollback point inside a routine outside Spike's trace (the scoreboard's skip range):
    // Spike has no state there; the restore is checked for completeness only
    in_skip = restore_free || (pc_seen && got_pc >= skip_lo && got_pc < skip_hi);
    if (in_skip) begin
      $display("group %0d: restored pc %h inside a routine outside Spike's trace", group, got_pc);
      want_pc = got_pc;
    end
    rpt.check(
      pc_seen && got_pc === want_pc, $sformatf(
      "group %0d: restored pc %h (written %0d), Spike's next pc %h", group, got_pc, pc_seen, want_pc
      ));
    rpt.check(csr_seen && last_csr_cycle < cyc, $sformatf(
              "group %0d: machine state written %0d, last at %0d, released at %0d",
              group,
              csr_seen,
              last_csr_cycle,
              cyc
              ));
    for (int r = 1; r < 32; r++) begin
      rpt.check(rf_seen[r] && (in_skip || got_regs[r] === want_regs[r]), $sformatf(
                "group %0d: restored x%0d = %h (written %0d), Spike holds %h",
                group,
                r,
                got_regs[r],
                rf_seen[r],
                want_regs[r]
                ));
    end
    $display("[cycle %0d] group %0d released, %0d cycles after the mismatch, %0d clears", cyc,
             group, cyc - t_mismatch, clears);
  endfunction

  // The replay log at the release: the accesses the slot sent (acc_left) that Spike's records
  // before the rollback point do not account for. Called by the boundary model at the release.
  function void set_log(longint acc_left, top_core_monitor mon);
    longint n_before;
    n_before = longint'(spike_accesses_before(mon.sb, rollback_idx) + mon.skipped_mem);
    rpt.check(acc_left >= n_before && acc_left - n_before <= ReplayEntries, $sformatf(
              "group %0d: %0d accesses left, %0d before the rollback point: %0d %s",
              group,
              acc_left,
              n_before,
              acc_left - n_before,
              "in the replay log"
              ));
    log_entries = (acc_left >= n_before) ? int'(acc_left - n_before) : 0;
    log_req.delete();
    for (int i = int'(fwd_hist.size()) - int'(log_entries); i < int'(fwd_hist.size()); i++) begin
      if (i >= 0) log_req.push_back(fwd_hist[i]);
    end
    replayed    = 0;
    replaying   = log_entries > 0;
    $display("group %0d: %0d entries in the replay log at the release", group, log_entries);
  endfunction
endclass
