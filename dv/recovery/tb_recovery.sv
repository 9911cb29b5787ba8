// tb_recovery: directed test of the rapid recovery unit (dl_recovery alone, group slot 0), written
// from the rapid recovery unit document (Backup set, Replay log, Sequence controller, Cycle
// budget, Registers, Fault codes). The bench drives the main slot's backup report with random
// register writes, CSR state and next PC and keeps its own copy of the state the set must hold:
// the reports accepted by the document's rule (idle, no trigger in the cycle). Expectations name
// the cycles the document gives for a trigger in cycle T with nothing outstanding.
// Sequences: (1) pair mismatch with one corrected register word and one corrected CSR word: hold
// T+1 .. T+23, clear T+7, restore beats T+8 .. T+23 to both members with the accepted state and
// not the reports of the frozen cycles, release T+23, CORR_COUNT, FaultBackupCorr; (2) pair with
// an uncorrectable word: Held, FaultBackupUncorr, UNCORR_COUNT and STATUS, no clear, left by the
// split; (3) triple outvote: the outvoted member held alone from T+1 until the clear, the
// majority quiesced (no access forwarded, withdraw) until its check ends, hold and clear from
// T+7, release T+23, restore to three members; (4) triple with an uncorrectable word: the
// majority never held, quiesced until T+6, the outvoted member held until the clear, the
// software-recovery interrupt until SP[0] is written, one clear cycle with the hold once the
// group sleeps, the member not held again in the reload while it still differs, interrupts
// masked in the reload, release when SP[0] is written 0; (5) replay: a logged access re-executed after
// the rollback is granted at once, answered from the log with its first response and not
// forwarded, then a new access is forwarded; a differing re-executed access is FaultReplay and
// restarts the sequence; (6) retire by mem_retire; (7) lock sequence, and a lock that finds an
// uncorrectable word; (8) second mismatches in restore beat 5 up to the held group; (9) the
// drain of an outstanding access with the withdraw; (10) a cancelled replay grant;
// (11) DEFER_TRIPLE (the outvoted member held alone); (12) RESYNC (quiesced like an outvote);
// (13) a full log; (14) a group that sleeps while it replays: interrupts stay masked, FaultReplay
// in the next cycle, restart; (15) DEFER_TRIPLE with the main core outvoted: sequence at once;
// (16) a restart while replaying by one outvoted member: the majority quiesced and replaying
// from the log, held after its clean check; (17) the same with an uncorrectable word: software
// path, the quiesced majority's retires applied so that a full log frees; (18) the replay
// watchdog; (19) two members differing during a quiesced drain with an uncorrectable word:
// held, no software path; (20) a replay fault of the majority in RecSwWait: held. (8) also
// reads RESTARTS and GROUP_CAUSE at the restart limit.
module tb_recovery #(
  parameter int unsigned Preset = 0
);
  import dl_recovery_pkg::*;

  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  localparam int unsigned N = Cfg.NumCores;
  localparam int unsigned G = dl_pkg::dl_group_slots(Cfg);
  localparam int unsigned MaxCycles = 20000;
  localparam int unsigned ReplayEntriesTb = Cfg.ReplayEntries;

  logic                             clk;
  logic                             rst_n;
  dl_hmr_pkg::hmr_mode_e    [G-1:0] group_mode;
  logic                     [N-1:0] core_helper;
  logic                     [G-1:0] mismatch;
  logic                     [N-1:0] core_mismatch;
  logic                     [G-1:0] nomajority;
  logic                     [G-1:0] sync_req;
  logic                     [N-1:0] sp_write;
  logic                     [N-1:0] sp_write_zero;
  dl_pkg::dl_backup_t       [G-1:0] report;
  logic                     [G-1:0] slot_sleep;
  logic                     [G-1:0] grp_req_valid;
  dl_pkg::dl_data_req_t     [G-1:0] grp_req;
  logic                     [G-1:0] grp_gnt;
  logic                     [G-1:0] grp_cancel;
  logic                     [G-1:0] grp_rsp_valid;
  dl_pkg::dl_data_rsp_t     [G-1:0] grp_rsp;
  logic                     [G-1:0] rtr_req_valid;
  dl_pkg::dl_data_req_t     [G-1:0] rtr_req;
  logic                     [G-1:0] rtr_gnt;
  logic                     [G-1:0] rtr_cancel;
  logic                     [G-1:0] rtr_rsp_valid;
  dl_pkg::dl_data_rsp_t     [G-1:0] rtr_rsp;
  logic                             reg_req_valid;
  logic                             reg_req_ready;
  dl_pkg::dl_reg_req_t              reg_req;
  logic                             reg_rsp_valid;
  dl_pkg::dl_reg_rsp_t              reg_rsp;
  logic                     [G-1:0] rec_hold;
  logic                     [N-1:0] member_hold;
  logic                     [G-1:0] rec_clear;
  logic                     [G-1:0] group_release;
  logic                     [G-1:0] rec_busy;
  logic                     [G-1:0] sync_fail;
  logic                     [G-1:0] rec_held;
  logic                     [G-1:0] rec_event_valid;
  dl_hmr_pkg::fault_event_t [G-1:0] rec_event;
  logic                     [N-1:0] restore_valid;
  dl_pkg::dl_restore_t      [N-1:0] restore;
  logic                     [N-1:0] rec_withdraw;
  logic                     [N-1:0] irq_mask;
  logic                     [N-1:0] sw_irq;
  logic                             irq_host;

  dl_recovery #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .group_mode_i      (group_mode),
    .core_helper_i     (core_helper),
    .group_mismatch_i  (mismatch),
    .core_mismatch_i   (core_mismatch),
    .group_nomajority_i(nomajority),
    .sync_req_i        (sync_req),
    .sp_write_i        (sp_write),
    .sp_write_zero_i   (sp_write_zero),
    .slot_report_i     (report),
    .slot_sleep_i      (slot_sleep),
    .grp_req_valid_i   (grp_req_valid),
    .grp_req_i         (grp_req),
    .grp_gnt_o         (grp_gnt),
    .grp_cancel_i      (grp_cancel),
    .grp_rsp_valid_o   (grp_rsp_valid),
    .grp_rsp_o         (grp_rsp),
    .rtr_req_valid_o   (rtr_req_valid),
    .rtr_req_o         (rtr_req),
    .rtr_gnt_i         (rtr_gnt),
    .rtr_cancel_o      (rtr_cancel),
    .rtr_rsp_valid_i   (rtr_rsp_valid),
    .rtr_rsp_i         (rtr_rsp),
    .reg_req_valid_i   (reg_req_valid),
    .reg_req_ready_o   (reg_req_ready),
    .reg_req_i         (reg_req),
    .reg_rsp_valid_o   (reg_rsp_valid),
    .reg_rsp_ready_i   (1'b1),
    .reg_rsp_o         (reg_rsp),
    .rec_hold_o        (rec_hold),
    .rec_member_hold_o (member_hold),
    .rec_clear_o       (rec_clear),
    .group_release_o   (group_release),
    .rec_busy_o        (rec_busy),
    .sync_fail_o       (sync_fail),
    .rec_held_o        (rec_held),
    .rec_event_valid_o (rec_event_valid),
    .rec_event_o       (rec_event),
    .restore_valid_o   (restore_valid),
    .restore_o         (restore),
    .rec_withdraw_o    (rec_withdraw),
    .irq_mask_o        (irq_mask),
    .sw_recovery_irq_o (sw_irq),
    .irq_host_o        (irq_host)
  );

  dl_common_tb_pkg::dl_tb_report rpt = new("recovery");

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned cyc;
  always @(posedge clk) cyc <= cyc + 1;

  // ---------------------------------------------------------------------------------------------
  // The router side: grants every request at once, answers it rsp_delay cycles after the next
  // one, in order, with the request's address plus one plus rsp_salt (so that a forwarded
  // response can be told from a logged one).
  // ---------------------------------------------------------------------------------------------

  int unsigned forwarded;
  logic [31:0] rsp_salt;
  int unsigned rsp_delay;
  int unsigned rsp_due[$];
  logic [31:0] rsp_data[$];
  assign rtr_gnt = rtr_req_valid;
  always @(posedge clk) begin
    rtr_rsp_valid[0] <= 1'b0;
    if (rst_n && rtr_req_valid[0]) begin
      forwarded++;
      rsp_due.push_back(cyc + 1 + rsp_delay);
      rsp_data.push_back(rtr_req[0].addr + 32'd1 + rsp_salt);
    end
    // cyc is the cycle ending at this edge: an answer due in the next cycle leaves now
    if (rst_n && rsp_due.size() != 0 && rsp_due[0] <= cyc + 1) begin
      rtr_rsp_valid[0] <= 1'b1;
      rtr_rsp[0].rdata <= rsp_data[0];
      rtr_rsp[0].err   <= 1'b0;
      void'(rsp_due.pop_front());
      void'(rsp_data.pop_front());
    end
  end

  // The redundancy unit ends its lock request at the release or at the failure of the lock.
  always @(posedge clk) begin
    if (group_release[0] || sync_fail[0]) sync_req[0] <= 1'b0;
  end

  for (genvar g = 1; g < G; g++) begin : gen_idle_slots
    assign rtr_rsp_valid[g] = 1'b0;
    assign rtr_rsp[g]       = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Event and output recording
  // ---------------------------------------------------------------------------------------------

  dl_pkg::dl_fault_e events[$];
  always @(posedge clk) begin
    if (rst_n && rec_event_valid[0]) begin
      events.push_back(rec_event[0].code);
      rpt.check(rec_event[0].core == 0 && rec_event[0].group == 0 && !rec_event[0].multi,
                "event: core, group or MULTI wrong");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // The state the backup set must hold: reports accepted by the document's rule
  // ---------------------------------------------------------------------------------------------

  logic                  [31:0] exp_rf                                                 [32];
  dl_pkg::dl_csr_state_t        exp_csr;
  logic                  [31:0] exp_pc;
  bit                           frozen;  // a sequence runs: no report is accepted
  bit                           drive_writes;  // random register writes in the reports
  bit                           defer;  // POLICY.DEFER_TRIPLE as the bench wrote it
  bit                           retire;  // mem_retire of the reports step() drives

  function automatic dl_pkg::dl_csr_state_t random_csr();
    logic [dl_pkg::CsrStateBits-1:0] v;
    for (int i = 0; i < dl_pkg::CsrStateBits; i += 32) v[i+:32] = $urandom();
    return dl_pkg::dl_csr_state_t'(v);
  endfunction

  // A new report for the coming cycle; applied to the copy if that cycle accepts it.
  task automatic drive_report(bit accepted);
    dl_pkg::dl_backup_t r;
    r = '0;
    if (drive_writes) begin
      for (int s = 0; s < 2; s++) begin
        r.rf_we[s] = $urandom_range(1);
        r.rf_waddr[s] = r.rf_we[s] ? 5'($urandom_range(31, 1)) : '0;
        r.rf_wdata[s] = r.rf_we[s] ? $urandom() : '0;
      end
    end
    r.csr        = random_csr();
    r.next_pc    = $urandom() & ~32'h1;
    r.mem_retire = retire;
    report[0]    = r;
    if (accepted) begin
      for (int s = 0; s < 2; s++) if (r.rf_we[s]) exp_rf[r.rf_waddr[s]] = r.rf_wdata[s];
      exp_csr = r.csr;
      exp_pc  = r.next_pc;
    end
  endtask

  // A report of this cycle that writes exactly the given registers (accepted: idle, no trigger).
  task automatic write_regs(int unsigned r0, logic [31:0] v0, int unsigned r1, logic [31:0] v1);
    dl_pkg::dl_backup_t r;
    r             = '0;
    r.rf_we       = 2'b11;
    r.rf_waddr[0] = 5'(r0);
    r.rf_waddr[1] = 5'(r1);
    r.rf_wdata[0] = v0;
    r.rf_wdata[1] = v1;
    r.csr         = random_csr();
    r.next_pc     = $urandom() & ~32'h1;
    report[0]     = r;
    exp_rf[r0]    = v0;
    exp_rf[r1]    = v1;  // slot 1 wins when both name one register
    exp_csr       = r.csr;
    exp_pc        = r.next_pc;
    @(posedge clk);
    #1;
  endtask

  // One cycle: inputs change after the negative edge; the cycle's report is accepted unless the
  // test says the cycle triggers or a sequence runs.
  task automatic step(bit trigger = 1'b0);
    // a mismatch blocks the report unless a triple defers its outvoted member
    drive_report(
      !frozen && !trigger && !nomajority[0]
                 && !(mismatch[0] && !(defer && group_mode[0] == dl_hmr_pkg::HmrTriple)));
    @(posedge clk);
    #1;
  endtask

  task automatic idle_cycles(int unsigned n);
    repeat (n) step();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------------------------

  task automatic reg_access(bit we, logic [11:0] offset, logic [31:0] wdata,
                            output logic [31:0] rdata);
    reg_req        = '0;
    reg_req.offset = offset;
    reg_req.we     = we;
    reg_req.be     = 4'hF;
    reg_req.wdata  = wdata;
    reg_req.src    = dl_pkg::RegSrcBits'(N);
    reg_req_valid  = 1'b1;
    do step(); while (!reg_req_ready);
    reg_req_valid = 1'b0;
    while (!reg_rsp_valid) step();
    rdata = reg_rsp.rdata;
    rpt.check(!reg_rsp.err, $sformatf("register %h: error response", offset));
  endtask

  task automatic reg_expect(logic [11:0] offset, logic [31:0] mask, logic [31:0] want, string what);
    logic [31:0] d;
    reg_access(1'b0, offset, '0, d);
    rpt.check((d & mask) == (want & mask), $sformatf(
              "%s: register %h reads %h, expected %h (mask %h)", what, offset, d, want, mask));
  endtask

  task automatic reg_write(logic [11:0] offset, logic [31:0] wdata);
    logic [31:0] d;
    reg_access(1'b1, offset, wdata, d);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Backup-word upsets (hierarchical, as the verification plan's upsets into backup words)
  // ---------------------------------------------------------------------------------------------

  task automatic flip_word(int unsigned word, int unsigned bit0, int unsigned bit1 = 99);
    u_dut.gen_group[0].u_backup.words_q[word][bit0] =
        !u_dut.gen_group[0].u_backup.words_q[word][bit0];
    if (bit1 != 99) begin
      u_dut.gen_group[0].u_backup.words_q[word][bit1] =
          !u_dut.gen_group[0].u_backup.words_q[word][bit1];
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Checks of one sequence, cycle by cycle from its trigger cycle T (the test is in cycle T)
  // ---------------------------------------------------------------------------------------------

  function automatic logic [N-1:0] members(bit triple);
    logic [N-1:0] m;
    m = '0;
    if (triple) begin
      for (int i = 0; i < 3; i++) m[dl_pkg::dl_triple_member(Cfg, 0, i)] = 1'b1;
    end else begin
      for (int i = 0; i < 2; i++) m[dl_pkg::dl_pair_member(Cfg, 0, i)] = 1'b1;
    end
    return m;
  endfunction

  // Runs a sequence started by the trigger of this cycle; hold_from is the first held cycle,
  // clear_at the clear cycle, counted from the trigger cycle. upset_csr: a CSR word is flipped
  // in the first frozen cycle. outvoted: the core flagged in the trigger cycle (-1: none); it
  // stays flagged until the release and must be held alone from T+1 to the clear. quiesce: the
  // group presents an access in every cycle before the hold, which must be neither forwarded
  // nor granted, and the withdraw must be high from T+1 to the clear. deferred_at: the cycle in
  // which the deferred access of the trigger cycle is answered (data 0), the only group
  // response before the clear (0: none expected).
  task automatic run_sequence(string what, bit triple, int unsigned hold_from,
                              int unsigned clear_at, int unsigned csr_word = 0, int outvoted = -1,
                              bit quiesce = 1'b0, int unsigned deferred_at = 0);
    logic [N-1:0] mem;
    logic [N-1:0] want_member;
    mem = members(triple);
    frozen = 1'b1;
    for (int unsigned t = 1; t <= clear_at + RestoreBeats; t++) begin
      // in cycle T + t
      if (t == 1 && csr_word != 0) flip_word(csr_word, 17);
      want_member = '0;
      if (outvoted >= 0) begin
        // flagged until its restored state reaches its reports (the settling restore beats)
        core_mismatch[outvoted] = t <= clear_at + RestoreSettleBeats;
        if (t <= clear_at) want_member[outvoted] = 1'b1;
      end
      if (quiesce && t < hold_from) begin
        grp_req_valid[0] = 1'b1;
        grp_req[0]       = '0;
        grp_req[0].addr  = 32'h1000_0200 + 32'(4 * t);
        #1;
        rpt.check(!rtr_req_valid[0] && !grp_gnt[0], $sformatf(
                  "%s: cycle T+%0d access forwarded or granted while quiesced", what, t));
      end else begin
        grp_req_valid[0] = 1'b0;
        grp_req[0]       = '0;
        #1;
      end
      if (quiesce && t < clear_at) begin
        rpt.check(rec_withdraw[0], $sformatf("%s: cycle T+%0d no withdraw", what, t));
      end
      if (quiesce && t <= clear_at) begin
        rpt.check(
          grp_rsp_valid[0] == (t == deferred_at) && (t != deferred_at || grp_rsp[0].rdata == '0),
          $sformatf(
          "%s: cycle T+%0d group response %b (data %h)", what, t, grp_rsp_valid[0], grp_rsp[0].rdata
          ));
      end
      rpt.check(member_hold == want_member, $sformatf(
                "%s: cycle T+%0d member hold %b, expected %b", what, t, member_hold, want_member));
      rpt.check(rec_hold[0] == ((t >= hold_from) && (t <= clear_at + RestoreBeats)), $sformatf(
                "%s: cycle T+%0d hold %b", what, t, rec_hold[0]));
      rpt.check(rec_busy[0], $sformatf("%s: cycle T+%0d not busy", what, t));
      rpt.check(rec_clear[0] == (t == clear_at), $sformatf(
                "%s: cycle T+%0d clear %b", what, t, rec_clear[0]));
      if (t > clear_at) begin
        int unsigned k;
        k = t - clear_at - 1;
        rpt.check(restore_valid == mem, $sformatf(
                  "%s: beat %0d restore_valid %b, expected %b", what, k, restore_valid, mem));
        for (int c = 0; c < N; c++) begin
          if (!mem[c]) continue;
          rpt.check(
            restore[c].rf_we[0] && restore[c].rf_waddr[0] == 5'(2 * k + 1)
                    && restore[c].rf_wdata[0] == exp_rf[2*k+1],
            $sformatf(
            "%s: beat %0d core %0d x%0d = %h, expected %h",
            what,
            k,
            c,
            restore[c].rf_waddr[0],
            restore[c].rf_wdata[0],
            exp_rf[2*k+1]
            ));
          if (k < RestoreBeats - 1) begin
            rpt.check(
              restore[c].rf_we[1] && restore[c].rf_waddr[1] == 5'(2 * k + 2)
                      && restore[c].rf_wdata[1] == exp_rf[2*k+2],
              $sformatf(
              "%s: beat %0d core %0d x%0d = %h, expected %h",
              what,
              k,
              c,
              restore[c].rf_waddr[1],
              restore[c].rf_wdata[1],
              exp_rf[2*k+2]
              ));
          end else begin
            rpt.check(!restore[c].rf_we[1], $sformatf("%s: last beat writes two words", what));
          end
          rpt.check(
            restore[c].csr_we == (k == 0) && restore[c].pc_we == (k == 0), $sformatf(
            "%s: beat %0d CSR/PC write enables %b %b", what, k, restore[c].csr_we, restore[c].pc_we
            ));
          if (k == 0) begin
            rpt.check(restore[c].csr == exp_csr && restore[c].pc == exp_pc, $sformatf(
                      "%s: core %0d CSR state or PC (%h, expected %h) differ",
                      what,
                      c,
                      restore[c].pc,
                      exp_pc
                      ));
          end
        end
        rpt.check(group_release[0] == (k == RestoreBeats - 1), $sformatf(
                  "%s: beat %0d release %b", what, k, group_release[0]));
      end else begin
        rpt.check(restore_valid == '0 && !group_release[0], $sformatf(
                  "%s: cycle T+%0d restore or release before the restore", what, t));
      end
      step();
    end
    frozen = 1'b0;
    if (outvoted >= 0) core_mismatch[outvoted] = 1'b0;
    rpt.check(!rec_busy[0] && !rec_hold[0] && restore_valid == '0 && member_hold == '0, $sformatf(
              "%s: not idle after the release", what));
  endtask

  task automatic expect_events(string what, dl_pkg::dl_fault_e want[$]);
    rpt.check(events.size() == want.size(), $sformatf(
              "%s: %0d recovery events, expected %0d", what, events.size(), want.size()));
    for (int i = 0; i < want.size() && i < events.size(); i++) begin
      rpt.check(events[i] == want[i], $sformatf(
                "%s: event %0d code %0d, expected %0d", what, i, events[i], want[i]));
    end
    events.delete();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------------------------

  // A data access of the group in this cycle; returns the cycle's grant and forwarded flag.
  task automatic access (logic [31:0] addr, bit we, output bit gnt, output bit fwd);
    grp_req_valid[0] = 1'b1;
    grp_req[0]       = '0;
    grp_req[0].addr  = addr;
    grp_req[0].we    = we;
    grp_req[0].be    = 4'hF;
    grp_req[0].wdata = addr ^ 32'hA5A5_0000;
    #1;
    gnt = grp_gnt[0];
    fwd = rtr_req_valid[0];
    step();
    grp_req_valid[0] = 1'b0;
    grp_req[0]       = '0;
  endtask

  initial begin
    automatic dl_pkg::dl_fault_e want[$];
    automatic bit gnt;
    automatic bit fwd;
    automatic logic [31:0] first_rsp;
    automatic int unsigned rf_word;
    cyc           = 0;
    forwarded     = 0;
    rsp_salt      = '0;
    rst_n         = 1'b0;
    group_mode    = '{default: dl_hmr_pkg::HmrIndependent};
    core_helper   = '0;
    mismatch      = '0;
    core_mismatch = '0;
    nomajority    = '0;
    sync_req      = '0;
    sp_write      = '0;
    sp_write_zero = '0;
    report        = '0;
    slot_sleep    = '0;
    grp_req_valid = '0;
    grp_req       = '0;
    grp_cancel    = '0;
    reg_req_valid = 1'b0;
    reg_req       = '0;
    frozen        = 1'b0;
    drive_writes  = 1'b1;
    defer         = 1'b0;
    retire        = 1'b0;
    for (int r = 0; r < 32; r++) exp_rf[r] = '0;
    exp_csr = '0;
    exp_pc  = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    reg_expect(OffId, '1, RecIdValue, "ID");
    reg_expect(
      OffConfig, '1, {
      4'h0, 4'(CheckBeats), 3'h0, 5'(CheckLanes), 8'(BackupWords), 4'(Cfg.ReplayEntries), 4'(G)},
      "CONFIG");
    // Every register written at least once (invalid words restore as 0 otherwise).
    for (int r = 1; r < 32; r += 2) write_regs(r, $urandom(), (r < 31) ? r + 1 : r, $urandom());
    idle_cycles(20);

    $display("[%0d] sequence (%s)", cyc, "1");
    // (1) pair: mismatch, corrected register and CSR words
    group_mode[0] = dl_hmr_pkg::HmrDual;
    idle_cycles(10);
    drive_writes = 1'b0;
    idle_cycles(3);
    rf_word = $urandom_range(RfWords - 1);
    flip_word(rf_word, $urandom_range(CodeBits - 1));
    mismatch[0] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("pair", 1'b0, 1, 7, CsrWord0 + 20);
    drive_writes = 1'b1;
    want = '{dl_pkg::FaultBackupCorr};
    expect_events("pair", want);
    reg_expect(OffCorrCount0, '1, 32'd2, "CORR_COUNT after the pair");
    reg_expect(OffGroupCause0, 32'h0001_001F, 32'h0001_0000 | 32'(dl_pkg::FaultDualMismatch),
               "GROUP_CAUSE after the pair");
    reg_expect(OffStatus, 32'h0000_0101, 32'h0000_0001, "STATUS after the pair");
    reg_write(OffStatus, 32'h1);
    reg_write(OffCorrCount0, 32'h0);
    reg_expect(OffCorrCount0, '1, 32'd0, "CORR_COUNT cleared");

    $display("[%0d] sequence (%s)", cyc, "2");
    // (2) pair: uncorrectable register word, held until the split
    idle_cycles(10);
    drive_writes = 1'b0;
    idle_cycles(3);
    flip_word(5, 3, 30);
    mismatch[0] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    frozen = 1'b1;
    for (int t = 1; t <= 30; t++) begin
      rpt.check(rec_hold[0] && !rec_clear[0] && restore_valid == '0, $sformatf(
                "uncorrectable pair: cycle T+%0d hold %b clear %b restore %b",
                t,
                rec_hold[0],
                rec_clear[0],
                restore_valid
                ));
      step();
    end
    rpt.check(rec_held[0] && rec_busy[0] && !group_release[0], "uncorrectable pair not held");
    reg_expect(OffGroupState0, 32'h7, 32'(RecHeld), "GROUP_STATE of the held pair");
    reg_expect(OffUncorrCount0, '1, 32'd1, "UNCORR_COUNT");
    reg_expect(OffStatus, 32'h0000_0100, 32'h0000_0100, "STATUS.UNCORR");
    want = '{dl_pkg::FaultBackupUncorr};
    expect_events("uncorrectable pair", want);
    group_mode[0] = dl_hmr_pkg::HmrIndependent;
    step();
    frozen = 1'b0;
    rpt.check(!rec_held[0] && !rec_hold[0] && !rec_busy[0], "held pair not left by its split");
    // independent again: reports are accepted; x6 (word 5) is written again
    drive_writes = 1'b1;
    write_regs(6, 32'h600D_0006, 6, 32'h600D_0006);
    reg_write(OffStatus, 32'h100);
    reg_write(OffUncorrCount0, 32'h0);
    idle_cycles(10);

    $display("[%0d] sequence (%s)", cyc, "3");
    // (3) triple: one outvoted member, held alone at once; the majority quiesced, held with the
    // clear after the check
    group_mode[0] = dl_hmr_pkg::HmrTriple;
    idle_cycles(10);
    // The access of the trigger cycle is deferred: granted, cancelled toward the router, answered
    // to the group (data 0) once it is held in T+7; nothing is outstanding from T+8, clear T+9.
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 1)] = 1'b1;
    grp_req_valid[0] = 1'b1;
    grp_req[0] = '0;
    grp_req[0].addr = 32'h8000_0280;  // an uncached fabric store: deferred
    grp_req[0].we = 1'b1;
    #1;
    rpt.check(grp_gnt[0] && rtr_req_valid[0] && rtr_cancel[0],
              "triple: trigger cycle's access not granted or not cancelled toward the router");
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("triple", 1'b1, 7, 9, 0, dl_pkg::dl_triple_member(Cfg, 0, 1), 1'b1, 7);
    want.delete();
    expect_events("triple", want);
    reg_expect(OffGroupCause0, 32'h0002_001F, 32'h0002_0000 | 32'(dl_pkg::FaultTripleOutvote),
               "GROUP_CAUSE after the triple");

    $display("[%0d] sequence (%s)", cyc, "4");
    // (4) triple: uncorrectable word, software recovery
    idle_cycles(10);
    drive_writes = 1'b0;
    idle_cycles(3);
    flip_word(9, 0, 1);
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 2)] = 1'b1;
    // the access of the trigger cycle is deferred, and forwarded again after the check
    grp_req_valid[0] = 1'b1;
    grp_req[0] = '0;
    grp_req[0].addr = 32'h8000_0310;  // an uncached fabric read: deferred
    #1;
    rpt.check(grp_gnt[0] && rtr_req_valid[0] && rtr_cancel[0],
              "software recovery: trigger cycle's access not granted or not cancelled");
    step(1'b1);
    mismatch[0] = 1'b0;
    for (int t = 1; t <= 20; t++) begin
      // an access in T+2 .. T+8 waits while the majority is quiesced and while the deferred
      // access is forwarded again (T+7), and leaves in T+8
      grp_req_valid[0] = t >= 2 && t <= 8;
      grp_req[0]       = '0;
      grp_req[0].addr  = 32'h1000_0300;
      #1;
      if (t >= 2 && t <= 8) begin
        rpt.check((rtr_req_valid[0] && grp_gnt[0]) == (t == 8), $sformatf(
                  "software recovery: cycle T+%0d access forwarded %b", t, rtr_req_valid[0]));
      end
      if (t == 7) begin
        rpt.check(rtr_req_valid[0] && !rtr_cancel[0] && rtr_req[0].addr == 32'h8000_0310,
                  "software recovery: deferred access not forwarded again in T+7");
      end
      // the router's answer to the cancelled access (T+1) is not passed on; the deferred
      // access's own answer comes in T+8, that of the access forwarded in T+8 in T+9
      rpt.check(
        grp_rsp_valid[0] == (t == 8 || t == 9)
                && (t != 8 || grp_rsp[0].rdata == 32'h8000_0311 + rsp_salt)
                && (t != 9 || grp_rsp[0].rdata == 32'h1000_0301 + rsp_salt),
        $sformatf(
        "software recovery: cycle T+%0d group response %b (data %h)",
        t,
        grp_rsp_valid[0],
        grp_rsp[0].rdata
        ));
      rpt.check(rec_withdraw[0] == (t <= 6), $sformatf(
                "software recovery: cycle T+%0d withdraw %b", t, rec_withdraw[0]));
      rpt.check(member_hold == (N'(1) << dl_pkg::dl_triple_member(Cfg, 0, 2)), $sformatf(
                "software recovery: cycle T+%0d member hold %b", t, member_hold));
      rpt.check(!rec_hold[0] && !rec_clear[0], $sformatf(
                "software recovery: cycle T+%0d held or cleared", t));
      rpt.check(sw_irq[0] == (t >= 7), $sformatf(
                "software recovery: cycle T+%0d interrupt %b", t, sw_irq[0]));
      // the set is frozen while it is checked, and takes the voted reports again afterwards
      frozen = t < 7;
      step();
    end
    reg_expect(OffGroupState0, 32'h0001_0007, 32'h0001_0000 | 32'(RecSwWait),
               "GROUP_STATE in software recovery");
    sp_write[0] = 1'b1;
    step();
    sp_write[0] = 1'b0;
    step();
    rpt.check(!sw_irq[0], "software recovery: interrupt after the SP write");
    idle_cycles(5);
    rpt.check(!rec_clear[0], "software recovery: cleared before the group sleeps");
    rpt.check(!irq_mask[0], "software recovery: interrupts masked before the reload");
    slot_sleep[0] = 1'b1;
    step();
    slot_sleep[0] = 1'b0;
    rpt.check(rec_clear[0] && rec_hold[0], "software recovery: no clear with hold once asleep");
    rpt.check(member_hold != '0, "software recovery: member released before the clear");
    rpt.check(irq_mask[0], "software recovery: interrupts not masked from the clear on");
    step();
    rpt.check(!rec_clear[0] && !rec_hold[0] && member_hold == '0,
              "software recovery: clear or hold longer than a cycle, or member still held");
    // in the reload the formerly outvoted member differs until the reload has written its state:
    // it is not held again, and the group's interrupts stay masked until the reload ends
    for (int t = 0; t < 10; t++) begin
      rpt.check(member_hold == '0 && irq_mask[0] && !rec_hold[0], $sformatf(
                "software recovery: reload cycle %0d member hold %b, mask %b, hold %b",
                t,
                member_hold,
                irq_mask[0],
                rec_hold[0]
                ));
      if (t == 6) core_mismatch = '0;
      step();
    end
    rpt.check(rec_busy[0] && !group_release[0], "software recovery ended before SP was zeroed");
    sp_write[0]      = 1'b1;
    sp_write_zero[0] = 1'b1;
    step();
    sp_write[0]      = 1'b0;
    sp_write_zero[0] = 1'b0;
    begin
      automatic int unsigned rel = 0;
      for (int t = 0; t < 3; t++) begin
        if (group_release[0]) rel++;
        step();
      end
      rpt.check(rel == 1, $sformatf("software recovery: %0d release cycles", rel));
    end
    rpt.check(!rec_busy[0], "software recovery: not idle after SP was zeroed");
    rpt.check(!irq_mask[0], "software recovery: interrupts masked after the reload");
    want = '{dl_pkg::FaultBackupUncorr};
    expect_events("software recovery", want);
    reg_write(OffStatus, 32'h101);
    drive_writes = 1'b1;
    // x10 (word 9), whose word is still uncorrectable, is written again
    write_regs(10, 32'h600D_000A, 10, 32'h600D_000A);
    idle_cycles(10);

    $display("[%0d] sequence (%s)", cyc, "5");
    // (5) replay: a pair rolls back over one logged store
    group_mode[0] = dl_hmr_pkg::HmrDual;
    idle_cycles(5);
    access (32'h1000_0040, 1'b1, gnt, fwd);
    rpt.check(gnt && fwd, "replay: first access not forwarded");
    first_rsp = 32'h1000_0041;
    step();  // its response
    rsp_salt = 32'h100;  // a forwarded answer from here on differs from the logged one
    reg_expect(OffGroupState0, 32'hF00, 32'h100, "GROUP_STATE: one log entry");
    mismatch[0] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("replay", 1'b0, 1, 7);
    rpt.check(irq_mask[0], "replay: interrupts not masked while replaying");
    forwarded = 0;
    access (32'h1000_0040, 1'b1, gnt, fwd);
    rpt.check(gnt && !fwd, "replay: re-executed access not granted at once or forwarded");
    rpt.check(
      grp_rsp_valid[0] && grp_rsp[0].rdata == first_rsp && !grp_rsp[0].err, $sformatf(
      "replay: answer %b %h, expected the logged %h", grp_rsp_valid[0], grp_rsp[0].rdata, first_rsp
      ));
    rpt.check(!irq_mask[0], "replay: interrupts still masked after the replay");
    access (32'h1000_0044, 1'b0, gnt, fwd);
    rpt.check(gnt && fwd, "replay: access after the replay not forwarded");
    rpt.check(grp_rsp_valid[0] && grp_rsp[0].rdata == 32'h1000_0145,
              "replay: forwarded answer after the replay wrong");
    want.delete();
    expect_events("replay", want);
    $display("[%0d] sequence (%s)", cyc, "6");
    // (6) retire: both entries leave with reports carrying mem_retire
    reg_expect(OffGroupState0, 32'hF00, 32'h200, "GROUP_STATE: two log entries");
    report[0].mem_retire = 1'b1;
    @(posedge clk);
    #1;
    @(posedge clk);
    #1;
    report[0].mem_retire = 1'b0;
    idle_cycles(3);
    reg_expect(OffGroupState0, 32'hF00, 32'h000, "GROUP_STATE: log empty after the retires");

    $display("[%0d] sequence (%s)", cyc, "5b");
    // (5b) a re-executed access that differs from its entry: FaultReplay, restart
    access (32'h1000_0080, 1'b0, gnt, fwd);
    step();
    mismatch[0] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("replay fault", 1'b0, 1, 7);
    access (32'h1000_0084, 1'b0, gnt, fwd);  // differs from the logged 0x...80
    rpt.check(gnt && !fwd, "replay fault: differing access forwarded");
    frozen = 1'b1;
    step();  // the fault flop, then the trigger in idle
    begin
      automatic bit restarted = 1'b0;
      for (int t = 0; t < 4; t++) begin
        if (rec_busy[0]) restarted = 1'b1;
        step();
      end
      rpt.check(restarted, "replay fault: no restart");
    end
    while (rec_busy[0]) step();
    frozen = 1'b0;
    want   = '{dl_pkg::FaultReplay};
    expect_events("replay fault", want);
    reg_expect(OffGroupCause0, 32'h1F, 32'(dl_pkg::FaultReplay),
               "GROUP_CAUSE after a replay fault");
    access (32'h1000_0080, 1'b0, gnt, fwd);
    rpt.check(gnt && !fwd && grp_rsp_valid[0] && grp_rsp[0].rdata == 32'h1000_0181,
              "replay fault: matching re-executed access not answered from the log");

    // the logged load of (5b) leaves the log
    report[0].mem_retire = 1'b1;
    @(posedge clk);
    #1;
    report[0].mem_retire = 1'b0;
    idle_cycles(3);
    reg_expect(OffGroupState0, 32'hF10, 32'h000, "GROUP_STATE: log empty before the lock");

    $display("[%0d] sequence (%s)", cyc, "7");
    // (7) lock sequence: the state of the main core into both members
    sync_req[0] = 1'b1;
    step(1'b1);
    run_sequence("lock", 1'b0, 1, 7);
    rpt.check(!sync_req[0], "lock: request not ended by the release");
    reg_expect(OffGroupCause0, 32'h1F, 32'h10, "GROUP_CAUSE after a lock");
    want.delete();
    expect_events("lock", want);

    $display("[%0d] sequence (%s)", cyc, "7b");
    // (7b) lock with an uncorrectable word: sync_fail, no clear, idle
    idle_cycles(5);
    drive_writes = 1'b0;
    idle_cycles(3);
    flip_word(20, 4, 5);
    sync_req[0] = 1'b1;
    step(1'b1);
    frozen = 1'b1;
    begin
      automatic int unsigned fails = 0;
      for (int t = 1; t <= 12; t++) begin
        rpt.check(!rec_clear[0] && restore_valid == '0, "failed lock: cleared or restored");
        if (sync_fail[0]) begin
          fails++;
          rpt.check(t == 7, $sformatf("failed lock: sync_fail in cycle T+%0d, expected T+7", t));
        end
        if (t >= 8) rpt.check(!rec_busy[0] && !rec_hold[0], "failed lock: not idle");
        step();
      end
      rpt.check(fails == 1, $sformatf("failed lock: %0d sync_fail pulses", fails));
    end
    frozen = 1'b0;
    want   = '{dl_pkg::FaultBackupUncorr};
    expect_events("failed lock", want);
    drive_writes = 1'b1;
    write_regs(21, 32'h600D_0015, 21, 32'h600D_0015);
    reg_write(OffStatus, 32'h101);

    $display("[%0d] sequence (%s)", cyc, "8");
    // (8) a second mismatch in restore beat 5 restarts from the frozen set; the fourth of them
    // ends held
    idle_cycles(5);
    mismatch[0] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    frozen = 1'b1;
    for (int r = 0; r <= MaxRestarts; r++) begin
      while (!(restore_valid != '0 && restore[0].pc_we)) step();  // restore beat 0
      repeat (5) step();
      rpt.check(restore_valid != '0 && rec_hold[0] && !restore[0].pc_we, $sformatf(
                "restart %0d: not restoring in beat 5", r));
      mismatch[0] = 1'b1;
      step();
      mismatch[0] = 1'b0;
      if (r < MaxRestarts) begin
        rpt.check(rec_busy[0] && rec_hold[0] && restore_valid == '0 && !rec_held[0], $sformatf(
                  "restart %0d: not draining again", r));
      end
      if (r == 0) begin
        reg_expect(OffGroupState0, 32'h3007, 32'h1000 | 32'(RecDrain), "GROUP_STATE: restart");
      end
    end
    step();
    rpt.check(rec_held[0] && rec_hold[0] && restore_valid == '0,
              "restart limit: group not held after the fourth second mismatch");
    // RESTARTS stays 3 (the fourth second mismatch starts no sequence); CODE is the restarts'
    reg_expect(OffGroupState0, 32'h3007, 32'h3000 | 32'(RecHeld),
               "GROUP_STATE at the restart limit");
    reg_expect(OffGroupCause0, 32'h1F, 32'(dl_pkg::FaultRecoveryAgain),
               "GROUP_CAUSE at the restart limit");
    want = '{
      dl_pkg::FaultRecoveryAgain,
      dl_pkg::FaultRecoveryAgain,
      dl_pkg::FaultRecoveryAgain,
      dl_pkg::FaultRecoveryAgain
    };
    expect_events("restarts", want);
    group_mode[0] = dl_hmr_pkg::HmrIndependent;
    step();
    frozen = 1'b0;
    rpt.check(!rec_busy[0] && !rec_held[0], "restart limit: not left by the split");

    $display("[%0d] sequence (%s)", cyc, "9");
    // (9) drain: an access outstanding for 12 cycles at the mismatch; the withdraw is high
    // while the held group drains and the clear waits for the response
    group_mode[0] = dl_hmr_pkg::HmrDual;
    idle_cycles(5);
    rsp_delay = 12;
    rsp_salt  = 32'h200;
    access (32'h1020_0010, 1'b0, gnt, fwd);  // granted in cycle T - 1
    mismatch[0] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    frozen = 1'b1;
    begin
      automatic int unsigned clear_t = 0;
      automatic int unsigned rsp_t = 0;
      for (int t = 1; t <= 40 && clear_t == 0; t++) begin
        if (grp_rsp_valid[0]) rsp_t = t;
        if (rec_clear[0]) clear_t = t;
        // the withdraw is high in every held cycle of the drain, and falls with the clear
        rpt.check(rec_withdraw[0] == (clear_t == 0) && rec_withdraw[N-1:1] == '0, $sformatf(
                  "drain: cycle T+%0d withdraw %b", t, rec_withdraw));
        step();
      end
      rpt.check(rsp_t == 12 && clear_t == 14, $sformatf(
                "drain: response in T+%0d, clear in T+%0d, expected T+12 and T+14", rsp_t, clear_t
                ));
    end
    while (rec_busy[0]) step();
    frozen    = 1'b0;
    rsp_delay = 0;
    // after the release the re-executed access is answered from the log, with its response
    access (32'h1020_0010, 1'b0, gnt, fwd);
    rpt.check(gnt && !fwd && grp_rsp_valid[0] && grp_rsp[0].rdata == 32'h1020_0211,
              "drain: logged response not replayed");
    report[0].mem_retire = 1'b1;
    @(posedge clk);
    #1;
    report[0].mem_retire = 1'b0;
    want.delete();
    expect_events("drain", want);

    $display("[%0d] sequence (%s)", cyc, "10");
    // (10) a cancelled replay grant is answered and takes no entry
    idle_cycles(5);
    access (32'h1000_00C0, 1'b1, gnt, fwd);
    step();
    mismatch[0] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("cancel", 1'b0, 1, 7);
    grp_cancel[0] = 1'b1;
    access (32'h1000_0FF0, 1'b0, gnt, fwd);  // an access cancelled by an older trap
    grp_cancel[0] = 1'b0;
    rpt.check(gnt && !fwd && grp_rsp_valid[0], "cancel: cancelled replay grant not answered");
    rpt.check(irq_mask[0], "cancel: the cancelled grant ended the replay");
    access (32'h1000_00C0, 1'b1, gnt, fwd);
    rpt.check(gnt && !fwd && grp_rsp_valid[0] && grp_rsp[0].rdata == 32'h1000_02C1,
              "cancel: logged access not answered after the cancelled one");
    rpt.check(!irq_mask[0], "cancel: still replaying");
    want.delete();
    expect_events("cancel", want);

    // the logged store of (10) leaves the log
    report[0].mem_retire = 1'b1;
    @(posedge clk);
    #1;
    report[0].mem_retire = 1'b0;

    $display("[%0d] sequence (%s)", cyc, "11");
    // (11) DEFER_TRIPLE: one outvoted member starts nothing; two members without majority do,
    // held from the next cycle
    group_mode[0] = dl_hmr_pkg::HmrTriple;
    reg_write(OffPolicy, 32'h1);
    defer = 1'b1;
    idle_cycles(3);
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 1)] = 1'b1;
    idle_cycles(20);  // the voted reports are accepted while the member stays outvoted
    rpt.check(!rec_busy[0] && !rec_hold[0], "deferred triple: sequence started");
    rpt.check(member_hold == (N'(1) << dl_pkg::dl_triple_member(Cfg, 0, 1)),
              "deferred triple: outvoted member not held alone");
    nomajority[0] = 1'b1;
    step(1'b1);
    mismatch[0]   = 1'b0;
    nomajority[0] = 1'b0;
    run_sequence("no majority", 1'b1, 1, 7, 0, dl_pkg::dl_triple_member(Cfg, 0, 1));
    reg_write(OffPolicy, 32'h0);
    defer = 1'b0;

    $display("[%0d] sequence (%s)", cyc, "12");
    // (12) RESYNC: a software request re-synchronizes the idle triple like an outvote
    idle_cycles(5);
    reg_write(OffResync, 32'h1);  // returns in the cycle after the acceptance: the trigger
    step(1'b1);
    run_sequence("resync", 1'b1, 7, 7, 0, -1, 1'b1);
    reg_expect(OffGroupCause0, 32'h1F, 32'h0, "GROUP_CAUSE after RESYNC");
    want.delete();
    expect_events("resync", want);

    $display("[%0d] sequence (%s)", cyc, "13");
    // (13) full log: the fifth access without a retire waits ungranted until an entry retires
    group_mode[0] = dl_hmr_pkg::HmrDual;
    idle_cycles(3);
    for (int i = 0; i < Cfg.ReplayEntries; i++) begin
      access (32'h1000_0100 + 32'(4 * i), 1'b0, gnt, fwd);
      rpt.check(gnt && fwd, $sformatf("full log: access %0d not forwarded", i));
    end
    access (32'h1000_0200, 1'b0, gnt, fwd);
    rpt.check(!gnt && !fwd, "full log: access granted into a full log");
    retire = 1'b1;
    access (32'h1000_0200, 1'b0, gnt, fwd);  // the retire is taken at the end of this cycle
    retire = 1'b0;
    rpt.check(!gnt && !fwd, "full log: granted in the retire's report cycle");
    access (32'h1000_0200, 1'b0, gnt, fwd);  // written into the set: one entry free
    rpt.check(!gnt, "full log: granted before the retired entry left");
    access (32'h1000_0200, 1'b0, gnt, fwd);
    rpt.check(gnt && fwd, "full log: access not granted after a retire");
    retire = 1'b1;
    idle_cycles(Cfg.ReplayEntries);
    retire = 1'b0;
    idle_cycles(3);
    reg_expect(OffGroupState0, 32'hF00, 32'h0, "full log: not empty after the retires");

    $display("[%0d] sequence (%s)", cyc, "14");
    // (14) a group that sleeps while it replays has left its logged stream: its interrupts stay
    // masked, the replay fault comes in the next cycle and the sequence restarts at once
    access (32'h1000_0300, 1'b0, gnt, fwd);
    first_rsp = 32'h1000_0301 + rsp_salt;
    step();
    mismatch[0] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("sleep in replay", 1'b0, 1, 7);
    rpt.check(irq_mask[0], "sleep in replay: interrupts not masked");
    slot_sleep[0] = 1'b1;
    step();  // cycle S: the main slot sleeps while an entry remains to replay
    slot_sleep[0] = 1'b0;
    frozen = 1'b1;
    rpt.check(irq_mask[0] && !rec_busy[0], "sleep in replay: unmasked, or busy in S + 1");
    grp_req_valid[0] = 1'b1;
    grp_req[0]       = '0;
    grp_req[0].addr  = 32'h1000_0FF8;
    #1;
    rpt.check(!rtr_req_valid[0], "sleep in replay: access forwarded after the fault");
    step();  // S + 1: the fault starts the sequence again
    grp_req_valid[0] = 1'b0;
    grp_req[0]       = '0;
    rpt.check(rec_busy[0] && rec_hold[0], "sleep in replay: no restart held in S + 2");
    while (rec_busy[0]) step();
    frozen = 1'b0;
    want   = '{dl_pkg::FaultReplay};
    expect_events("sleep in replay", want);
    reg_expect(OffGroupCause0, 32'h1F, 32'(dl_pkg::FaultReplay),
               "GROUP_CAUSE after a sleep in replay");
    reg_expect(OffGroupState0, 32'h3000, 32'h1000, "GROUP_STATE: one restart after the sleep");
    rpt.check(irq_mask[0], "sleep in replay: not replaying after the restart");
    access (32'h1000_0300, 1'b0, gnt, fwd);
    rpt.check(gnt && !fwd && grp_rsp_valid[0] && grp_rsp[0].rdata == first_rsp,
              "sleep in replay: logged access not answered from the log after the restart");
    rpt.check(!irq_mask[0], "sleep in replay: masked after the last logged access");
    retire = 1'b1;
    step();
    retire = 1'b0;
    idle_cycles(3);

    $display("[%0d] sequence (%s)", cyc, "15");
    // (15) DEFER_TRIPLE = 1 and the main core outvoted: re-synchronized at once, like an outvote
    // with DEFER_TRIPLE = 0 (majority quiesced, held with the clear after its check)
    group_mode[0] = dl_hmr_pkg::HmrTriple;
    reg_write(OffPolicy, 32'h1);
    defer = 1'b1;
    idle_cycles(3);
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 0)] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("outvoted main core", 1'b1, 7, 7, 0, dl_pkg::dl_triple_member(Cfg, 0, 0), 1'b1);
    reg_expect(OffGroupCause0, 32'h1F, 32'(dl_pkg::FaultTripleOutvote),
               "GROUP_CAUSE after the outvoted main core");
    want.delete();
    expect_events("outvoted main core", want);
    // an outvoted helper is still deferred
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 2)] = 1'b1;
    mismatch[0] = 1'b1;
    idle_cycles(5);
    rpt.check(!rec_busy[0] && member_hold == (N'(1) << dl_pkg::dl_triple_member(Cfg, 0, 2)),
              "deferred helper: sequence started or helper not held alone");
    mismatch[0]   = 1'b0;
    core_mismatch = '0;
    group_mode[0] = dl_hmr_pkg::HmrIndependent;  // the split clears the members itself
    step();
    step();
    rpt.check(member_hold == '0, "deferred helper: held after the split");
    reg_write(OffPolicy, 32'h0);
    defer = 1'b0;

    $display("[%0d] sequence (%s)", cyc, "16");
    // (16) a restart while the log replays, by one outvoted member: the majority is quiesced,
    // goes on replaying from the log, and is held only after its clean check
    group_mode[0] = dl_hmr_pkg::HmrTriple;
    idle_cycles(5);
    rsp_salt = 32'h300;
    access (32'h1000_0400, 1'b1, gnt, fwd);
    first_rsp = 32'h1000_0701;
    step();
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 1)] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("replay restart: first", 1'b1, 7, 7, 0, dl_pkg::dl_triple_member(Cfg, 0, 1), 1'b1);
    rsp_salt = 32'h400;
    rpt.check(irq_mask[0], "replay restart: not replaying");
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 2)] = 1'b1;
    step(1'b1);  // trigger T while the log replays
    mismatch[0] = 1'b0;
    frozen = 1'b1;
    for (int unsigned t = 1; t <= 7 + RestoreBeats; t++) begin
      core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 2)] = t <= 7 + RestoreSettleBeats;
      grp_req_valid[0] = t <= 6;
      grp_req[0] = '0;
      grp_req[0].addr = (t == 1) ? 32'h1000_0400 : 32'h1000_0480;
      grp_req[0].we = t == 1;
      grp_req[0].be = (t == 1) ? 4'hF : 4'h0;
      grp_req[0].wdata = (t == 1) ? (32'h1000_0400 ^ 32'hA5A5_0000) : '0;
      #1;
      if (t == 1) begin
        rpt.check(grp_gnt[0] && !rtr_req_valid[0],
                  "replay restart: replayed access of the quiesced majority not granted");
      end else if (t <= 6) begin
        rpt.check(!grp_gnt[0] && !rtr_req_valid[0], $sformatf(
                  "replay restart: T+%0d access granted or forwarded (quiesced)", t));
      end
      if (t == 2) begin
        rpt.check(grp_rsp_valid[0] && grp_rsp[0].rdata == first_rsp,
                  "replay restart: replayed access not answered from the log");
      end
      rpt.check(member_hold == ((t <= 7) ? (N'(1) << dl_pkg::dl_triple_member(Cfg, 0, 2)) : '0),
                $sformatf("replay restart: T+%0d member hold %b", t, member_hold));
      rpt.check(rec_hold[0] == (t >= 7), $sformatf("replay restart: T+%0d hold %b", t, rec_hold[0]
                ));
      rpt.check(rec_clear[0] == (t == 7), $sformatf(
                "replay restart: T+%0d clear %b", t, rec_clear[0]));
      rpt.check(rec_withdraw[0] == (t <= 6), $sformatf(
                "replay restart: T+%0d withdraw %b", t, rec_withdraw[0]));
      rpt.check(group_release[0] == (t == 7 + RestoreBeats), $sformatf(
                "replay restart: T+%0d release %b", t, group_release[0]));
      rpt.check(!sw_irq[0], "replay restart: software recovery requested");
      step();
    end
    grp_req_valid[0] = 1'b0;
    grp_req[0]       = '0;
    core_mismatch    = '0;
    frozen           = 1'b0;
    want             = '{dl_pkg::FaultRecoveryAgain};
    expect_events("replay restart", want);
    reg_expect(OffGroupCause0, 32'h1F, 32'(dl_pkg::FaultRecoveryAgain),
               "GROUP_CAUSE after the replay restart");
    reg_expect(OffGroupState0, 32'h3000, 32'h1000, "GROUP_STATE: one restart (replay)");
    access (32'h1000_0400, 1'b1, gnt, fwd);
    rpt.check(gnt && !fwd && grp_rsp_valid[0] && grp_rsp[0].rdata == first_rsp,
              "replay restart: logged access not replayed from the head after the release");
    retire = 1'b1;
    step();
    retire = 1'b0;
    idle_cycles(3);
    reg_expect(OffGroupState0, 32'hF10, 32'h0, "replay restart: log not empty");

    $display("[%0d] sequence (%s)", cyc, "17");
    // (17) the same restart with an uncorrectable word: the software path, with the majority's
    // replay where it stands; the retires it committed while quiesced are applied in RecSwWait,
    // so that the full log frees
    for (int i = 0; i < Cfg.ReplayEntries; i++) begin
      access (32'h1000_0500 + 32'(4 * i), 1'b0, gnt, fwd);
      rpt.check(gnt && fwd, $sformatf("software path after a restart: access %0d", i));
    end
    step();
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 1)] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("software path after a restart: first", 1'b1, 7, 7, 0, dl_pkg::dl_triple_member(
                 Cfg, 0, 1), 1'b1);
    drive_writes = 1'b0;
    flip_word(13, 2, 7);  // x14: uncorrectable, not rewritten by the reports from here on
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 2)] = 1'b1;
    step(1'b1);  // trigger T while the log replays its four entries
    mismatch[0] = 1'b0;
    frozen = 1'b1;
    begin
      automatic int unsigned fwd_t = 0;
      for (int unsigned t = 1; t <= 14; t++) begin
        // entries replayed in T+1 .. T+4, their instructions' retires reported in T+2 .. T+5;
        // a new access from T+5 on waits while quiesced and while the log is full
        grp_req_valid[0] = (t <= ReplayEntriesTb) || (t >= 5 && fwd_t == 0);
        grp_req[0] = '0;
        grp_req[0].addr = (t <= ReplayEntriesTb) ? 32'h1000_0500 + 32'(4 * (t - 1)) : 32'h1000_0580;
        grp_req[0].be = 4'hF;
        grp_req[0].wdata = (t <= ReplayEntriesTb) ? grp_req[0].addr ^ 32'hA5A5_0000 : '0;
        retire = (t >= 2) && (t <= ReplayEntriesTb + 1);
        #1;
        if (t <= ReplayEntriesTb) begin
          rpt.check(grp_gnt[0] && !rtr_req_valid[0], $sformatf(
                    "software path after a restart: T+%0d entry not replayed", t));
        end else if (fwd_t == 0 && rtr_req_valid[0] && grp_gnt[0]) begin
          fwd_t = t;
        end
        rpt.check(!rec_hold[0] && !rec_clear[0], $sformatf(
                  "software path after a restart: T+%0d held or cleared", t));
        rpt.check(sw_irq[0] == (t >= 7), $sformatf(
                  "software path after a restart: T+%0d interrupt %b", t, sw_irq[0]));
        rpt.check(member_hold == (N'(1) << dl_pkg::dl_triple_member(Cfg, 0, 2)), $sformatf(
                  "software path after a restart: T+%0d member hold %b", t, member_hold));
        frozen = t < 7;
        step();
      end
      retire = 1'b0;
      grp_req_valid[0] = 1'b0;
      grp_req[0] = '0;
      // four skipped retires applied in T+7 .. T+10, one per cycle: the full log has room for
      // the waiting access from T+8
      rpt.check(fwd_t == 8, $sformatf("software path after a restart: access in T+%0d", fwd_t));
    end
    reg_expect(OffGroupState0, 32'hF17, 32'h100 | 32'(RecSwWait),
               "software path after a restart: GROUP_STATE (one entry, RecSwWait)");
    sp_write[0] = 1'b1;
    step();
    sp_write[0]   = 1'b0;
    slot_sleep[0] = 1'b1;
    step();
    slot_sleep[0] = 1'b0;
    rpt.check(rec_clear[0] && rec_hold[0], "software path after a restart: no clear once asleep");
    core_mismatch = '0;
    step();
    sp_write[0]      = 1'b1;
    sp_write_zero[0] = 1'b1;
    step();
    sp_write[0]      = 1'b0;
    sp_write_zero[0] = 1'b0;
    repeat (3) step();
    rpt.check(!rec_busy[0], "software path after a restart: not idle after SP was zeroed");
    frozen = 1'b0;
    want   = '{dl_pkg::FaultRecoveryAgain, dl_pkg::FaultBackupUncorr};
    expect_events("software path after a restart", want);
    reg_write(OffStatus, 32'h101);
    drive_writes = 1'b1;
    write_regs(14, 32'h600D_000E, 14, 32'h600D_000E);
    reg_expect(OffGroupState0, 32'hF00, 32'h0, "software path after a restart: log not flushed");

    $display("[%0d] sequence (%s)", cyc, "18");
    // (18) the replay watchdog: ReplayTimeout idle cycles without a replay grant
    group_mode[0] = dl_hmr_pkg::HmrDual;
    idle_cycles(3);
    access (32'h1000_0600, 1'b0, gnt, fwd);
    step();
    mismatch[0] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("watchdog", 1'b0, 1, 7);
    begin
      automatic int unsigned fault_t = 0;
      automatic logic [31:0] keep_rf[32];
      automatic dl_pkg::dl_csr_state_t keep_csr;
      automatic logic [31:0] keep_pc;
      // The bench sees the restart only in the cycle after its trigger: the report of the
      // trigger cycle, which the unit does not accept, is taken back out of the copy (a register
      // it names keeps its older value in the set), and no report is stepped once busy.
      for (int unsigned t = 1; t <= ReplayTimeout + 8 && fault_t == 0; t++) begin
        if (rec_busy[0]) begin
          fault_t = t;
          exp_rf  = keep_rf;
          exp_csr = keep_csr;
          exp_pc  = keep_pc;
        end else begin
          keep_rf  = exp_rf;
          keep_csr = exp_csr;
          keep_pc  = exp_pc;
          step();
        end
      end
      // the timer counts from the first replaying cycle; the fault flop, then the trigger
      rpt.check(fault_t >= ReplayTimeout && fault_t <= ReplayTimeout + 4, $sformatf(
                "watchdog: restart %0d cycles after the release", fault_t));
    end
    frozen = 1'b1;
    while (rec_busy[0]) step();
    frozen = 1'b0;
    want   = '{dl_pkg::FaultReplay};
    expect_events("watchdog", want);
    access (32'h1000_0600, 1'b0, gnt, fwd);
    rpt.check(gnt && !fwd && grp_rsp_valid[0], "watchdog: logged access not replayed after it");
    retire = 1'b1;
    step();
    retire = 1'b0;

    $display("[%0d] sequence (%s)", cyc, "19");
    // (19) a quiesced triple whose second member differs during the check, which finds an
    // uncorrectable word: no two members agree and they were held, so the group stays held
    group_mode[0] = dl_hmr_pkg::HmrTriple;
    idle_cycles(5);
    drive_writes = 1'b0;
    idle_cycles(3);
    flip_word(3, 5, 6);
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 1)] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    frozen = 1'b1;
    for (int unsigned t = 1; t <= 12; t++) begin
      nomajority[0] = t == 3;
      #1;
      rpt.check(rec_hold[0] == (t >= 4), $sformatf(
                "no majority in the check: T+%0d hold %b", t, rec_hold[0]));
      rpt.check(!rec_clear[0] && !sw_irq[0] && restore_valid == '0, $sformatf(
                "no majority in the check: T+%0d cleared, restored or interrupt", t));
      step();
    end
    nomajority[0] = 1'b0;
    rpt.check(rec_held[0], "no majority in the check: not held");
    want = '{dl_pkg::FaultBackupUncorr};
    expect_events("no majority in the check", want);
    core_mismatch = '0;
    group_mode[0] = dl_hmr_pkg::HmrIndependent;
    step();
    frozen = 1'b0;
    rpt.check(!rec_busy[0] && !rec_held[0], "no majority in the check: not left by the split");
    reg_write(OffStatus, 32'h100);
    drive_writes = 1'b1;
    write_regs(4, 32'h600D_0004, 4, 32'h600D_0004);

    $display("[%0d] sequence (%s)", cyc, "20");
    // (20) the software path after a restart while the log replays, the majority still
    // replaying in RecSwWait: a differing replayed access is FaultReplay and holds the group
    group_mode[0] = dl_hmr_pkg::HmrTriple;
    idle_cycles(5);
    access (32'h1000_0700, 1'b0, gnt, fwd);
    access (32'h1000_0704, 1'b0, gnt, fwd);
    step();
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 1)] = 1'b1;
    step(1'b1);
    mismatch[0] = 1'b0;
    run_sequence("replay fault in software path: first", 1'b1, 7, 7, 0, dl_pkg::dl_triple_member(
                 Cfg, 0, 1), 1'b1);
    drive_writes = 1'b0;
    flip_word(17, 1, 9);  // x18: uncorrectable
    mismatch[0] = 1'b1;
    core_mismatch[dl_pkg::dl_triple_member(Cfg, 0, 2)] = 1'b1;
    step(1'b1);  // trigger T while both entries remain to replay
    mismatch[0] = 1'b0;
    frozen = 1'b1;
    for (int unsigned t = 1; t <= 11; t++) begin
      // entry 0 replayed in T+1 (quiesced); entry 1 replayed with a different address in T+8
      grp_req_valid[0] = (t == 1) || (t == 8);
      grp_req[0]       = '0;
      grp_req[0].addr  = (t == 1) ? 32'h1000_0700 : 32'h1000_0708;
      grp_req[0].be    = 4'hF;
      grp_req[0].wdata = grp_req[0].addr ^ 32'hA5A5_0000;
      #1;
      if (t == 1 || t == 8) begin
        rpt.check(grp_gnt[0] && !rtr_req_valid[0], $sformatf(
                  "replay fault in software path: T+%0d not replayed", t));
      end
      rpt.check(sw_irq[0] == (t >= 7 && t <= 9), $sformatf(
                "replay fault in software path: T+%0d interrupt %b", t, sw_irq[0]));
      rpt.check(rec_hold[0] == (t >= 10), $sformatf(
                "replay fault in software path: T+%0d hold %b", t, rec_hold[0]));
      rpt.check(rec_held[0] == (t >= 10), $sformatf(
                "replay fault in software path: T+%0d held %b", t, rec_held[0]));
      frozen = t < 7;
      step();
    end
    grp_req_valid[0] = 1'b0;
    grp_req[0] = '0;
    frozen = 1'b1;
    want = '{dl_pkg::FaultRecoveryAgain, dl_pkg::FaultBackupUncorr, dl_pkg::FaultReplay};
    expect_events("replay fault in software path", want);
    core_mismatch = '0;
    group_mode[0] = dl_hmr_pkg::HmrIndependent;
    step();
    frozen = 1'b0;
    rpt.check(!rec_busy[0] && !rec_held[0], "replay fault in software path: not left by the split");
    reg_write(OffStatus, 32'h101);
    drive_writes = 1'b1;
    write_regs(18, 32'h600D_0012, 18, 32'h600D_0012);

    idle_cycles(5);
    rpt.summary();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  end

  initial begin
    #(MaxCycles * 10);
    dl_common_tb_pkg::dl_tb_report::timeout("simulation did not end");
  end

endmodule
