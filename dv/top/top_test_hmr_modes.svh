// top_test_hmr_modes: the mode registers and the fault log of the redundancy unit, through the
// slave port, with the cores not fetching. ID, CONFIG and the reset values; offsets without a
// register answer err, writes to read-only registers are ignored without an error. A fixed
// sequence of mode requests: an enable is rejected exactly when a core of the group belongs to
// an active group of the other kind, a disable before the cores start is accepted; after each
// request the register (EN, ACTIVE, REJECTED) and GROUP_STATUS against the model; each
// rejection is a FaultModeReject log entry (main core, group slot) that sets no fault output;
// each accepted change of EN pulses every member's reservation clear for one cycle, a split
// invalidates each helper's L0 once (top-level document, Group transitions). A write without
// byte 0 is no request. The log: entries in order, stamps, reading never pops, FAULT_POP; the
// host interrupt while it is not empty (IRQ_ENABLE bit 1); overflow: with the log and the
// capture register full, one more rejection is lost and sets OVERFLOW. Started cores (mode
// requests, cases 1, 2, 5, 10, 11): with pair 0 formed, FETCH_EN (every core) starts the cores;
// a rewrite of pair 0 with EN = 1 is accepted, an enable of another group and of a triple
// overlapping it are rejected (REJECTED, FaultModeReject, EN unchanged), the split of the
// running pair is a split-lock exit (accepted, the helper cleared, no fault), an enable of the
// split pair is rejected; then a cluster reset. Last, groups formed with a helper whose boot
// address differs from the main core's (redundancy unit document, Mode requests): in the first
// cycle of the new mode the bundles differ, so pair 0 logs FaultDualMismatch and triple 0
// logs FaultTripleOutvote for its member 2 (the first group formed shares no helper with the
// second); each is re-synchronized by the rapid recovery unit (one sequence, GROUP_CAUSE of
// the recovery page, reservation clears at the release), after which OUTVOTED and HELD are
// clear; group slot 0's fault output keeps the first code.
class top_test_hmr_modes extends top_group_base;
  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  // Does group (kind, k) share a core with an active group of the other kind?
  function bit overlaps(bit is_triple, int unsigned k);
    logic [7:0] mine;
    logic [7:0] other;
    mine  = is_triple ? triple_mask(k) : pair_mask(k);
    other = '0;
    if (is_triple) begin
      for (int unsigned p = 0; p < num_pairs; p++) if (pair_on[p]) other |= pair_mask(p);
    end else begin
      for (int unsigned t = 0; t < num_triples; t++) if (triple_on[t]) other |= triple_mask(t);
    end
    return (mine & other) != 0;
  endfunction

  bit          rejected_p[MaxSlots];
  // cores whose fetch enable input has been 1 since reset
  logic [7:0]  started;
  bit          rejected_t[MaxSlots];
  // cycles with the reservation clear / the L0 invalidate high, per core, seen and expected
  int unsigned resv_seen [MaxCores];
  int unsigned resv_want [MaxCores];
  int unsigned inval_seen[MaxCores];
  int unsigned inval_want[MaxCores];

  task pulse_monitor();
    forever begin
      @(posedge inj.clk_core_i);
      #0.3;
      if (env.in_reset || (env.ctrl.rst_n !== 1'b1)) continue;
      for (int unsigned c = 0; c < n; c++) begin
        if (inj.resv_clear[c] === 1'b1) resv_seen[c]++;
        if (inj.l0_inval[c] === 1'b1) inval_seen[c]++;
      end
    end
  endtask

  function void check_pulses(string what);
    for (int unsigned c = 0; c < n; c++) begin
      grpt.check(resv_seen[c] == resv_want[c] && inval_seen[c] == inval_want[c],
                 $sformatf({"%s: core %0d reservation clear high %0d cycles (expected %0d), ",
                            "L0 invalidate %0d (expected %0d)"}, what, c, resv_seen[c],
                           resv_want[c], inval_seen[c], inval_want[c]));
    end
  endfunction

  // One mode request of the host and its checks (redundancy unit document, Mode requests; the
  // host is never the target's main core, so no split-lock entry starts). An enable of an
  // inactive group is rejected when it overlaps an active group of the other kind (case 1) or
  // a member has started (case 5), and forms the group otherwise (case 3); an enable of an
  // active group is accepted without a change (case 2). A disable is always accepted: an
  // active group splits (case 8 before startup; once started, the split-lock exit of case 10,
  // which clears the helpers and lets the main core go on), an inactive one does not change
  // (case 11). An accepted request clears OUTVOTED and keeps HELD unless it splits the group;
  // status_after is what the test expects there once the new mode is in effect (a mismatch of
  // the members).
  task request(bit is_triple, int unsigned k, bit en, logic [2:0] status_after = 3'b000);
    bit          accept;
    bit          is_on;
    bit          grp_started;
    logic [11:0] offset;
    logic [31:0] want;
    longint      cyc;
    if (k >= (is_triple ? num_triples : num_pairs)) return;
    offset      = is_triple ? HmrTripleMode0 + 12'(4 * k) : HmrPairMode0 + 12'(4 * k);
    is_on       = is_triple ? triple_on[k] : pair_on[k];
    grp_started = (started & (is_triple ? triple_mask(k) : pair_mask(k))) != '0;
    accept      = !en || is_on || (!overlaps(is_triple, k) && !grp_started);
    cyc    = env.ctrl.cycle;
    hmr_write(offset, 32'(en));
    if (accept && (en != (is_triple ? triple_on[k] : pair_on[k]))) begin
      for (int unsigned m = 0; m < (is_triple ? 3 : 2); m++) begin
        int unsigned c;
        c = is_triple ? triple_member(k, m) : pair_member(k, m);
        resv_want[c]++;
        if (!en && m > 0) inval_want[c]++;
      end
    end
    if (accept) begin
      if (is_triple) begin
        triple_on[k]  = en;
        rejected_t[k] = 1'b0;
        outvoted[k]   = status_after;
        held_t[k]     = en && held_t[k];
      end else begin
        pair_on[k]    = en;
        rejected_p[k] = 1'b0;
        held[k]       = en && (held[k] || status_after[0]);
      end
    end else begin
      if (is_triple) rejected_t[k] = 1'b1;
      else rejected_p[k] = 1'b1;
      add_event(CodeReject, k, k, 1'b0, cyc);
    end
    update_groups();
    want = is_triple ? 32'(triple_on[k]) | (32'(triple_on[k]) << 1) | (32'(rejected_t[k]) << 8)
                     | (32'(outvoted[k]) << 16) | (32'(triple_on[k] && held_t[k]) << 24)
                     : 32'(pair_on[k]) | (32'(pair_on[k]) << 1) | (32'(rejected_p[k]) << 8)
                     | (32'(pair_on[k] && held[k]) << 16);
    hmr_expect($sformatf("%s_MODE[%0d] after %s request", is_triple ? "TRIPLE" : "PAIR", k,
                         en ? "enable" : "disable"), offset, want);
    hmr_expect("GROUP_STATUS", HmrGroupStatus, group_status());
    if (env.fault_allowed == '0) begin
      grpt.check(env.ctrl.fault_valid === '0, "a mode request raised a fault output");
    end
    check_pulses($sformatf("%s_MODE[%0d] %s request", is_triple ? "TRIPLE" : "PAIR", k,
                           en ? "enable" : "disable"));
  endtask

  // The log entries against the model, but without exact stamps for the rejected requests
  // (the event cycle is the write's acceptance, inside the host access): stamps only advance.
  task check_reject_log(int unsigned count);
    logic [31:0] head;
    logic [31:0] stamp;
    logic [31:0] last;
    hmr_expect("FAULT_STATUS", HmrFaultStatus, 32'h1 | (32'(count) << 8));
    for (int unsigned i = 0; i < count; i++) begin
      fault_rec_t r;
      r = events.pop_front();
      hmr_read(HmrFaultHead, head);
      hmr_read(HmrFaultStamp, stamp);
      grpt.check(head === (32'h8000_0000 | 32'(r.code) | (32'(r.core) << 8)
                           | (32'(r.group) << 16)),
                 $sformatf("log entry %0d: FAULT_HEAD %h, expected code %0d core %0d group %0d",
                           i, head, r.code, r.core, r.group));
      if (i > 0) begin
        grpt.check(stamp > last, $sformatf("log entry %0d: stamp %0d not after %0d", i, stamp,
                                           last));
      end
      last = stamp;
      hmr_expect("FAULT_HEAD read again", HmrFaultHead, head);
      hmr_write(HmrFaultPop, 32'h1);
    end
  endtask

  // Cluster control's BOOT_ADDR[c].
  task set_boot(int unsigned c, logic [31:0] addr);
    ctrl_write(12'h040 + 12'(4 * c), addr);
  endtask

  // The started rule (redundancy unit document, Mode requests): pair 0 formed before
  // FETCH_EN (case 3); once FETCH_EN has started every core, a rewrite of the running pair with
  // EN = 1 is accepted without a change (case 2), an enable of another pair (case 5) and of a
  // triple overlapping pair 0 (case 1) are rejected (REJECTED, FaultModeReject, EN unchanged);
  // the host's split of the running, unheld pair is the split-lock exit (case 10): accepted,
  // independent at once, reservation clears of both members and an L0 invalidate of the
  // helper, no fault; an enable of pair 0 again is rejected (case 5, its cores have started),
  // a disable of the inactive pair changes nothing (case 11). Ends with a cluster reset, which
  // clears the modes and the started state.
  task started_rule();
    request(0, 0, 1);
    hmr_expect("GROUP_STATUS with pair 0 before FETCH_EN", HmrGroupStatus, group_status());
    // the helper runs the main core's program, not its own, and after the exit its own from
    // its boot address: its monitor (already running) stops comparing with Spike until the
    // reset
    env.mon[pair_member(0, 1)].done = 1'b1;
    env.boot();
    started = 8'((16'(1) << n) - 1);
    repeat (20) @(posedge env.ctrl.clk_core_i);
    request(0, 0, 1);
    grpt.check(!rejected_p[0] && pair_on[0], "the rewrite of the running pair 0 was rejected");
    request(0, 1, 1);
    request(1, 0, 1);
    request(0, 0, 0);
    grpt.check(!rejected_p[0] && !pair_on[0],
               "the split of the running pair 0 was not accepted as an exit");
    grpt.check(env.ctrl.fault_valid === '0, "the exit of the running pair 0 set a fault output");
    request(0, 0, 1);
    grpt.check(rejected_p[0] && !pair_on[0],
               "the enable of pair 0 with started cores was not rejected");
    request(0, 0, 0);
    // pair 1 (absent at board-mgmt), the overlapping triple, pair 0 after its exit
    grpt.check(events.size() == ((num_pairs > 1) ? 3 : 2),
               $sformatf("%0d rejections after FETCH_EN", events.size()));
    grpt.check(env.ctrl.fault_valid === '0, "a rejected request after FETCH_EN set a fault output");
    check_reject_log(events.size());
    hmr_expect("FAULT_STATUS after the started-rule pops", HmrFaultStatus, 32'h0);
    env.reset_cluster(8);
    repeat (50) @(posedge env.ctrl.clk_core_i);
    foreach (env.mon[c]) env.mon[c].restart();
    started = '0;
    for (int unsigned g = 0; g < MaxSlots; g++) begin
      pair_on[g]    = 1'b0;
      triple_on[g]  = 1'b0;
      rejected_p[g] = 1'b0;
      rejected_t[g] = 1'b0;
      held[g]       = 1'b0;
      held_t[g]     = 1'b0;
      outvoted[g]   = 3'b000;
    end
    update_groups();
    hmr_expect("PAIR_MODE[0] after the reset", HmrPairMode0, 32'h0);
    hmr_expect("GROUP_STATUS after the reset", HmrGroupStatus, 32'h0);
  endtask

  // A group formed before startup from a helper whose boot address differs: its bundle differs
  // in the first cycle of the new mode (redundancy unit document, Mode requests), the group is
  // held and the rapid recovery unit restores every member from the main core's backup set and
  // releases it (one sequence; the members then agree: a helper takes its main slot's inputs,
  // boot address included). Returns once the release is visible in the recovery page.
  task form_mismatching(bit is_triple, int unsigned h, logic [31:0] completed_before);
    logic [11:0] offset;
    logic [31:0] value;
    logic [ 1:0] resp;
    longint      cyc;
    int unsigned waited;
    offset = is_triple ? HmrTripleMode0 : HmrPairMode0;
    cyc    = env.ctrl.cycle;
    hmr_write(offset, 32'h1);
    if (is_triple) triple_on[0] = 1'b1;
    else pair_on[0] = 1'b1;
    update_groups();
    // the mode change and the release of the recovery pulse every member's reservation clear
    for (int unsigned m = 0; m < (is_triple ? 3 : 2); m++) begin
      resv_want[is_triple ? triple_member(0, m) : pair_member(0, m)] += 2;
    end
    add_event(is_triple ? CodeTriple : CodeDual, is_triple ? h : 0, 0, 1'b0, cyc);
    waited = 0;
    do begin
      repeat (20) @(posedge env.ctrl.clk_core_i);
      waited += 20;
      env.host.read32(cfg.slv_reg(dl_pkg::PageRecovery, 12'h020), value, resp);
    end while (value[31:16] == completed_before[15:0] && waited < 2000);
    grpt.check(resp === 2'b00 && value === ((completed_before + 1) << 16 |
                                            32'(is_triple ? CodeTriple : CodeDual)),
               $sformatf("GROUP_CAUSE[0] %h after the mismatch of the new %s", value,
                         is_triple ? "triple" : "pair"));
    repeat (50) @(posedge env.ctrl.clk_core_i);
    hmr_expect($sformatf("%s_MODE[0] after its recovery", is_triple ? "TRIPLE" : "PAIR"), offset,
               32'h3);
    hmr_expect("GROUP_STATUS after the recovery", HmrGroupStatus, group_status());
    check_pulses("mode change and recovery of a mismatching group");
  endtask

  // Pair 0 formed with its helper's boot address changed: held, recovered, released; then a
  // rewrite with EN = 1 (accepted without a change) and the split (not started).
  task pair_mismatch(logic [31:0] completed_before);
    int unsigned h;
    h = pair_member(0, 1);
    set_boot(h, dl_pkg::BootAddrDefault + 32'h1000);
    form_mismatching(1'b0, h, completed_before);
    request(0, 0, 1);
    hmr_expect("PAIR_MODE[0] after a rewrite of the recovered pair", HmrPairMode0, 32'h3);
    request(0, 0, 0);
    hmr_expect("PAIR_MODE[0] after the split", HmrPairMode0, 32'h0);
    hmr_expect("GROUP_STATUS after the split", HmrGroupStatus, 32'h0);
    set_boot(h, dl_pkg::BootAddrDefault);
  endtask

  // Triple 0 formed with its member 2's boot address changed: outvoted, re-synchronized at once
  // (policy DEFER_TRIPLE = 0), OUTVOTED cleared by the release; then the split.
  task triple_mismatch(logic [31:0] completed_before);
    int unsigned h;
    h = triple_member(0, 2);
    set_boot(h, dl_pkg::BootAddrDefault + 32'h2000);
    form_mismatching(1'b1, h, completed_before);
    request(1, 0, 0);
    hmr_expect("TRIPLE_MODE[0] after the split", HmrTripleMode0, 32'h0);
    hmr_expect("GROUP_STATUS after the triple's split", HmrGroupStatus, 32'h0);
    set_boot(h, dl_pkg::BootAddrDefault);
  endtask

  // A recovery restores every member from the main core's backup set, so a member of the first
  // group no longer holds its own boot state; the second group must differ only in its helper
  // with the changed boot address. The first group is therefore the one that shares no helper
  // with the second: the triple first where the pair's helper is in no triple 0
  // (flow-offload: pair (0, 3), triple (0, 2, 4)), the pair first otherwise (board-mgmt: pair
  // (0, 1), triple (0, 1, 2), whose member 2 is in no pair).
  task boot_mismatch();
    fault_rec_t  want[$];
    bit          pair_first;
    logic [ 3:0] first_code;
    logic [ 7:0] tmask;
    env.fault_allowed = 1;
    tmask      = triple_mask(0);
    pair_first = tmask[pair_member(0, 1)];
    first_code = pair_first ? CodeDual : CodeTriple;
    if (pair_first) pair_mismatch(32'h0);
    else triple_mismatch(32'h0);
    check_fault_regs();
    if (pair_first) triple_mismatch(32'h1);
    else pair_mismatch(32'h1);
    grpt.check(env.ctrl.fault_valid[0] === 1'b1 && env.ctrl.fault_code[0] == first_code,
               $sformatf("fault_valid_o[0] %b code %0d after the second group's mismatch",
                         env.ctrl.fault_valid[0], env.ctrl.fault_code[0]));
    // group slot 0 keeps the first code; the log holds both, oldest first
    hmr_expect("FAULT_OUT after the boot-address mismatches", HmrFaultOut, 32'h1);
    hmr_expect("FAULT_CODE keeps the first code", HmrFaultCode, 32'(first_code));
    want = events;
    for (int unsigned i = 0; i < want.size(); i++) begin
      logic [31:0] head;
      logic [31:0] members;
      hmr_read(HmrFaultHead, head);
      // MEMBERS (bits 27:25) of a triple event: the one differing member
      members = (want[i].code == CodeTriple) ? (32'h1 << (25 + want[i].core / (n / 3))) : 32'h0;
      grpt.check(head === (32'h8000_0000 | 32'(want[i].code) | (32'(want[i].core) << 8)
                           | members),
                 $sformatf({"boot-address log entry %0d: FAULT_HEAD %h, expected code %0d ",
                            "core %0d group 0"}, i, head, want[i].code, want[i].core));
      hmr_write(HmrFaultPop, 32'h1);
    end
    events.delete();
    hmr_expect("FAULT_STATUS after the pops", HmrFaultStatus, 32'h0);
    hmr_write(HmrFaultOut, 32'h1);
    repeat (4) @(posedge env.ctrl.clk_core_i);
    grpt.check(env.ctrl.fault_valid === '0, "fault_valid_o after the FAULT_OUT clear");
    hmr_expect("FAULT_OUT at the end", HmrFaultOut, 32'h0);
    env.fault_allowed = 0;
  endtask

  virtual task body();
    logic [31:0] cfg_want;
    logic [31:0] value;
    logic [ 1:0] resp;
    bit          aborted;
    int unsigned rejections;
    started = '0;
    for (int unsigned g = 0; g < MaxSlots; g++) begin
      rejected_p[g] = 1'b0;
      rejected_t[g] = 1'b0;
    end
    for (int unsigned c = 0; c < MaxCores; c++) begin
      resv_seen[c]  = 0;
      resv_want[c]  = 0;
      inval_seen[c] = 0;
      inval_want[c] = 0;
    end
    fork
      pulse_monitor();
    join_none
    env.irq_allowed = 1'b1;
    // identification, configuration, reset values
    hmr_expect("ID", HmrId, HmrIdValue);
    cfg_want = 32'(n) | (32'(num_pairs) << 4) | (32'(num_triples) << 8)
             | (32'(DefaultLogDepth) << 16);
    hmr_expect("CONFIG", HmrConfig, cfg_want);
    hmr_expect("GROUP_STATUS after reset", HmrGroupStatus, 32'h0);
    for (int unsigned p = 0; p < num_pairs; p++) begin
      hmr_expect($sformatf("PAIR_MODE[%0d] after reset", p), HmrPairMode0 + 12'(4 * p), 32'h0);
    end
    for (int unsigned t = 0; t < num_triples; t++) begin
      hmr_expect($sformatf("TRIPLE_MODE[%0d] after reset", t), HmrTripleMode0 + 12'(4 * t),
                 32'h0);
    end
    hmr_expect("FAULT_STATUS after reset", HmrFaultStatus, 32'h0);
    hmr_expect("FAULT_HEAD after reset", HmrFaultHead, 32'h0);
    hmr_expect("FAULT_STAMP after reset", HmrFaultStamp, 32'h0);
    hmr_expect("FAULT_POP reads 0", HmrFaultPop, 32'h0);
    hmr_expect("FAULT_OUT after reset", HmrFaultOut, 32'h0);
    hmr_expect("FAULT_CODE after reset", HmrFaultCode, 32'h0);
    hmr_expect("IRQ_ENABLE after reset", HmrIrqEnable, 32'h0);
    // offsets without a register, writes to read-only registers
    hmr_read(12'h00C, value, 2'b10);
    hmr_write(12'h00C, 32'h1, 2'b10);
    hmr_read(HmrPairMode0 + 12'(4 * num_pairs), value, 2'b10);
    hmr_write(HmrPairMode0 + 12'(4 * num_pairs), 32'h1, 2'b10);
    hmr_read(HmrTripleMode0 + 12'(4 * num_triples), value, 2'b10);
    hmr_write(HmrTripleMode0 + 12'(4 * num_triples), 32'h1, 2'b10);
    hmr_read(12'h05C, value, 2'b10);
    hmr_read(12'hFFC, value, 2'b10);
    // writes to read-only registers are ignored without an error
    hmr_write(HmrId, 32'h0);
    hmr_write(HmrConfig, 32'h0);
    hmr_write(HmrGroupStatus, 32'hff);
    hmr_write(HmrFaultHead, 32'h1);
    hmr_write(HmrFaultStamp, 32'h1);
    hmr_write(HmrFaultCode, 32'h1);
    hmr_expect("ID after a write", HmrId, HmrIdValue);
    hmr_expect("CONFIG after a write", HmrConfig, cfg_want);
    hmr_expect("GROUP_STATUS after a write", HmrGroupStatus, 32'h0);
    hmr_expect("FAULT_HEAD after a write", HmrFaultHead, 32'h0);
    hmr_expect("FAULT_STAMP after a write", HmrFaultStamp, 32'h0);
    hmr_expect("FAULT_CODE after a write", HmrFaultCode, 32'h0);
    // the mode requests
    request(0, 0, 1);
    request(1, 0, 1);
    request(1, 1, 1);
    request(0, 1, 1);
    request(0, 2, 1);
    request(0, 0, 0);
    request(1, 0, 1);
    request(0, 1, 0);
    request(0, 2, 0);
    request(1, 0, 1);
    request(0, 0, 1);
    request(0, 1, 1);
    request(0, 2, 1);
    request(1, 1, 1);
    request(0, 1, 0);
    // a write without byte 0 is no mode request: PAIR_MODE[0] keeps EN and REJECTED
    value = 32'(pair_on[0]) | (32'(rejected_p[0]) << 8);
    env.host.write(cfg.slv_reg(dl_pkg::PageHmr, HmrPairMode0 + 12'h1), 0, 64'h1, resp, aborted);
    grpt.check(resp === 2'b00, $sformatf("PAIR_MODE[0] byte-1 write: response %0d", resp));
    hmr_expect("PAIR_MODE[0] after a write without byte 0", HmrPairMode0, value);
    hmr_expect("GROUP_STATUS after a write without byte 0", HmrGroupStatus, group_status());
    rejections = events.size();
    grpt.check(rejections >= 2, $sformatf("only %0d rejections in the sequence", rejections));
    hmr_expect("FAULT_OUT after rejections", HmrFaultOut, 32'h0);
    hmr_expect("FAULT_CODE after rejections", HmrFaultCode, 32'h0);
    // host interrupt while the log is not empty, through cluster control's source
    repeat (IrqLatency) @(posedge env.ctrl.clk_core_i);
    grpt.check(env.ctrl.irq_host === 1'b0, "irq_host_o high with IRQ_ENABLE clear");
    hmr_write(HmrIrqEnable, 32'h2);
    ctrl_write(CtrlIrqEnable, 32'h1);
    hmr_expect("IRQ_ENABLE", HmrIrqEnable, 32'h2);
    repeat (IrqLatency) @(posedge env.ctrl.clk_core_i);
    grpt.check(env.ctrl.irq_host === 1'b1, "irq_host_o low with a log entry and IRQ_ENABLE[1]");
    check_reject_log(rejections);
    hmr_expect("FAULT_STATUS after the pops", HmrFaultStatus, 32'h0);
    hmr_expect("FAULT_HEAD after the pops", HmrFaultHead, 32'h0, 32'h8000_0000);
    ctrl_write(CtrlIrqStatus, 32'hffff_ffff);
    repeat (IrqLatency) @(posedge env.ctrl.clk_core_i);
    grpt.check(env.ctrl.irq_host === 1'b0, "irq_host_o high with an empty log");
    hmr_write(HmrIrqEnable, 32'h0);
    // overflow: every triple on, so every pair enable is rejected; depth + 1 entries are kept
    // (log and capture register), the next is lost
    request(0, 0, 0);
    request(0, 1, 0);
    request(0, 2, 0);
    request(1, 0, 1);
    request(1, 1, 1);
    for (int unsigned i = 0; i < log_depth + 2; i++) request(0, 0, 1);
    hmr_expect("FAULT_STATUS with the log full", HmrFaultStatus,
               32'h3 | (32'(log_depth) << 8));
    hmr_write(HmrFaultStatus, 32'h2);
    hmr_expect("FAULT_STATUS after the OVERFLOW clear", HmrFaultStatus,
               32'h1 | (32'(log_depth) << 8));
    void'(events.pop_back());  // the lost one
    for (int unsigned i = 0; i < log_depth + 1; i++) begin
      logic [31:0] head;
      fault_rec_t  r;
      r = events.pop_front();
      hmr_read(HmrFaultHead, head);
      grpt.check(head === (32'h8000_0000 | 32'(r.code) | (32'(r.core) << 8)
                           | (32'(r.group) << 16)),
                 $sformatf("overflow log entry %0d: FAULT_HEAD %h", i, head));
      hmr_write(HmrFaultPop, 32'h1);
    end
    hmr_expect("FAULT_STATUS after emptying", HmrFaultStatus, 32'h0);
    // split everything
    for (int unsigned t = 0; t < num_triples; t++) request(1, t, 0);
    hmr_expect("GROUP_STATUS at the end", HmrGroupStatus, 32'h0);
    hmr_expect("FAULT_OUT before the boot-address mismatches", HmrFaultOut, 32'h0);
    started_rule();
    boot_mismatch();
    begin
      int unsigned resv_total;
      int unsigned inval_total;
      resv_total  = 0;
      inval_total = 0;
      for (int unsigned c = 0; c < n; c++) begin
        resv_total += resv_seen[c];
        inval_total += inval_seen[c];
      end
      $display("reservation clears %0d cycles, L0 invalidates %0d cycles", resv_total,
               inval_total);
      grpt.check(resv_total > 0 && inval_total > 0, "no reservation clear or L0 invalidate");
    end
    finish();
  endtask
endclass
