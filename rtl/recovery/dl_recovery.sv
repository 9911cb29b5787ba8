// dl_recovery: rapid recovery unit. Per group slot g (main core g, g < NumCores/2): a SECDED
// backup set of core g's architectural state written from the main slot's checked or voted
// backup report (dl_recovery_backup), a replay log interposed on the main slot's data port
// (dl_recovery_replay) and the sequence controller (dl_recovery_ctrl: hold, drain, check, clear,
// restore, release, replay; lock sequences of the split-lock state machine; software recovery
// of a triple). The restore port of core c comes from the group slot whose active group holds
// c; an independent core is never restored. Register target on page PageRecovery
// (dl_recovery_regs). Fault events go to the redundancy unit's log.
// RetireOnResponse: 1 while the core's report carries no mem_retire (the oldest logged entry is
// retired by the report of its response cycle), 0 once it does. irq_mask_o masks a main slot's
// interrupts while its log replays (the slot sleeping then is a replay fault) and in a software
// reload. rec_member_hold_o holds the outvoted member of a triple alone from the cycle after it
// differs until the clear of its group (the cluster gives it no response meanwhile); never in a
// software reload.
// Latency: data port interposition one 2:1 select by a flop per path; hold, clear, release,
// withdraw and events from flops; restore data from the set's flops through two selects.
// Register port: valid/ready, response one cycle after acceptance.
module dl_recovery #(
  parameter  dl_pkg::dl_cfg_t Cfg              = dl_pkg::DlCfgFlowOffload,
  parameter  type             data_req_t       = dl_pkg::dl_data_req_t,
  parameter  type             data_rsp_t       = dl_pkg::dl_data_rsp_t,
  parameter  type             backup_t         = dl_pkg::dl_backup_t,
  parameter  type             restore_t        = dl_pkg::dl_restore_t,
  parameter  type             reg_req_t        = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t        = dl_pkg::dl_reg_rsp_t,
  parameter  bit              RetireOnResponse = 1'b0,
  localparam int unsigned     NumCores         = Cfg.NumCores,
  localparam int unsigned     GroupSlots       = dl_pkg::dl_group_slots(Cfg)
) (
  // clock and reset
  input  logic                                      clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                                      rst_ni,
  // verilator lint_on SYNCASYNCNET
  // group state from the redundancy unit
  input  dl_hmr_pkg::hmr_mode_e    [GroupSlots-1:0] group_mode_i,
  input  logic                     [  NumCores-1:0] core_helper_i,
  input  logic                     [GroupSlots-1:0] group_mismatch_i,    // late
  input  logic                     [  NumCores-1:0] core_mismatch_i,     // late
  input  logic                     [GroupSlots-1:0] group_nomajority_i,  // late
  input  logic                     [GroupSlots-1:0] sync_req_i,
  input  logic                     [  NumCores-1:0] sp_write_i,
  input  logic                     [  NumCores-1:0] sp_write_zero_i,
  // main slots: backup report and sleep (slot_out of the redundancy unit)
  input  backup_t                  [GroupSlots-1:0] slot_report_i,
  input  logic                     [GroupSlots-1:0] slot_sleep_i,        // sleep && !wake
  // main slots' data ports, group side (redundancy unit)
  input  logic                     [GroupSlots-1:0] grp_req_valid_i,
  input  data_req_t                [GroupSlots-1:0] grp_req_i,
  output logic                     [GroupSlots-1:0] grp_gnt_o,
  input  logic                     [GroupSlots-1:0] grp_cancel_i,
  output logic                     [GroupSlots-1:0] grp_rsp_valid_o,
  output data_rsp_t                [GroupSlots-1:0] grp_rsp_o,
  // main slots' data ports, router side
  output logic                     [GroupSlots-1:0] rtr_req_valid_o,
  output data_req_t                [GroupSlots-1:0] rtr_req_o,
  input  logic                     [GroupSlots-1:0] rtr_gnt_i,
  output logic                     [GroupSlots-1:0] rtr_cancel_o,
  input  logic                     [GroupSlots-1:0] rtr_rsp_valid_i,
  input  data_rsp_t                [GroupSlots-1:0] rtr_rsp_i,
  // register target (page PageRecovery)
  input  logic                                      reg_req_valid_i,
  output logic                                      reg_req_ready_o,
  input  reg_req_t                                  reg_req_i,
  output logic                                      reg_rsp_valid_o,
  input  logic                                      reg_rsp_ready_i,
  output reg_rsp_t                                  reg_rsp_o,
  // to the redundancy unit
  output logic                     [GroupSlots-1:0] rec_hold_o,
  output logic                     [  NumCores-1:0] rec_member_hold_o,
  output logic                     [GroupSlots-1:0] rec_clear_o,
  output logic                     [GroupSlots-1:0] group_release_o,
  output logic                     [GroupSlots-1:0] rec_busy_o,
  output logic                     [GroupSlots-1:0] sync_fail_o,
  output logic                     [GroupSlots-1:0] rec_held_o,
  output logic                     [GroupSlots-1:0] rec_event_valid_o,
  output dl_hmr_pkg::fault_event_t [GroupSlots-1:0] rec_event_o,
  // to the cores and core slots
  output logic                     [  NumCores-1:0] restore_valid_o,
  output restore_t                 [  NumCores-1:0] restore_o,
  output logic                     [  NumCores-1:0] rec_withdraw_o,
  output logic                     [  NumCores-1:0] irq_mask_o,
  output logic                     [  NumCores-1:0] sw_recovery_irq_o,
  // host interrupt (HostIrqRecovery)
  output logic                                      irq_host_o
);

  import dl_recovery_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_recovery: invalid configuration");
  end
  if (($bits(
      restore_t
    ) != $bits(
      dl_pkg::dl_restore_t
    )) || ($bits(
      backup_t
    ) != $bits(
      dl_pkg::dl_backup_t
    ))) begin : gen_type_check
    $fatal(1, "dl_recovery: backup_t and restore_t must have the layouts of the package types");
  end

  localparam int unsigned CntBits = $clog2(CheckLanes + 1);
  localparam int unsigned EntryBits = $clog2(Cfg.ReplayEntries + 1);

  // ---------------------------------------------------------------------------------------------
  // Per group slot: backup set, replay log, controller
  // ---------------------------------------------------------------------------------------------

  logic                [GroupSlots-1:0]                  restore_valid_g;
  dl_pkg::dl_restore_t [GroupSlots-1:0]                  restore_g;
  logic                                                  defer_triple;
  logic                [GroupSlots-1:0]                  resync;
  rec_state_e          [GroupSlots-1:0]                  state;
  logic                [GroupSlots-1:0]                  replaying;
  logic                [GroupSlots-1:0][  EntryBits-1:0] entries;
  logic                [GroupSlots-1:0][RestartBits-1:0] restarts;
  logic                [GroupSlots-1:0]                  sw_irq;
  dl_pkg::dl_fault_e   [GroupSlots-1:0]                  cause;
  logic                [GroupSlots-1:0]                  cause_lock;
  logic                [GroupSlots-1:0]                  done;
  logic                [GroupSlots-1:0]                  uncorr_found;
  logic                [GroupSlots-1:0]                  check_valid;
  logic                [GroupSlots-1:0][    CntBits-1:0] check_corr;
  logic                [GroupSlots-1:0][    CntBits-1:0] check_uncorr;
  logic                [GroupSlots-1:0]                  withdraw;
  logic                [GroupSlots-1:0]                  quiesce;

  for (genvar g = 0; g < GroupSlots; g++) begin : gen_group
    logic                                      capture;
    logic                                      accept;
    logic                                      report_retire;
    logic                                      retire;
    logic                                      write;
    logic                                      check_start;
    logic                                      check_last;
    logic                [RestoreBeatBits-1:0] restore_beat;
    dl_pkg::dl_restore_t                       set_restore;
    logic                                      restore_state;
    logic                                      restore_valid;
    logic                                      rsp_commit;
    logic                                      drained;
    logic                                      replay_fault;
    logic                                      replay_start;
    logic                                      replay_run;
    logic                                      log_flush;
    logic                                      defer;
    logic                                      defer_main;
    logic                                      defer_outvote;
    logic                                      defer_resync;
    logic                                      reissue;
    logic                                      skip_count;
    logic                                      skip_apply;
    logic                                      skip_drop;

    // The helper flag of the cycle whose commits this cycle's report describes: the cycle before
    // for the core's registered report, this cycle for a combinational one. Where core g leaves
    // a group, its slot carries its own report from the first independent cycle on, but that
    // report still describes a cycle of the group (core g's register file followed the group's,
    // and the group's report retires the group's accesses in the group's log): it must be taken
    // neither by the set nor by this slot's log.
    logic                                      report_helper;
    logic                                      skip_retire;

    if (RetireOnResponse) begin : gen_report_helper_now
      assign report_helper = core_helper_i[g];
    end else begin : gen_report_helper_reg
      logic report_helper_q;  // core g was a helper in the cycle before

      always_ff @(posedge clk_i or negedge rst_ni) begin : proc_report_helper
        if (!rst_ni) begin
          report_helper_q <= 1'b0;
        end else begin
          report_helper_q <= core_helper_i[g];
        end
      end

      assign report_helper = report_helper_q;
    end

    assign skip_retire = skip_count && report_retire && !report_helper;

    // The retire of this cycle's report: the core's own field, or, while the core does not
    // drive it, a response of a logged (or replayed) access in this cycle.
    if (RetireOnResponse) begin : gen_retire_on_response
      logic unused_mem_retire;
      assign report_retire     = rsp_commit;
      assign unused_mem_retire = slot_report_i[g].mem_retire;
    end else begin : gen_retire_from_report
      logic unused_rsp_commit;
      assign report_retire     = slot_report_i[g].mem_retire;
      assign unused_rsp_commit = rsp_commit;
    end

    dl_recovery_backup #(
      .Cfg      (Cfg),
      .backup_t (backup_t),
      .restore_t(dl_pkg::dl_restore_t)
    ) u_backup (
      .clk_i,
      .rst_ni,
      .report_i       (slot_report_i[g]),
      .capture_i      (capture),
      .accept_i       (accept),
      .retire_i       (report_retire),
      .helper_i       (core_helper_i[g]),
      .report_helper_i(report_helper),
      .retire_o       (retire),
      .write_o        (write),
      .check_start_i  (check_start),
      .check_valid_o  (check_valid[g]),
      .check_last_o   (check_last),
      .check_corr_o   (check_corr[g]),
      .check_uncorr_o (check_uncorr[g]),
      .restore_beat_i (restore_beat),
      .restore_o      (set_restore)
    );

    dl_recovery_replay #(
      .Cfg       (Cfg),
      .data_req_t(data_req_t),
      .data_rsp_t(data_rsp_t)
    ) u_replay (
      .clk_i,
      .rst_ni,
      .grp_req_valid_i(grp_req_valid_i[g]),
      .grp_req_i      (grp_req_i[g]),
      .grp_gnt_o      (grp_gnt_o[g]),
      .grp_cancel_i   (grp_cancel_i[g]),
      .grp_rsp_valid_o(grp_rsp_valid_o[g]),
      .grp_rsp_o      (grp_rsp_o[g]),
      .rtr_req_valid_o(rtr_req_valid_o[g]),
      .rtr_req_o      (rtr_req_o[g]),
      .rtr_gnt_i      (rtr_gnt_i[g]),
      .rtr_cancel_o   (rtr_cancel_o[g]),
      .rtr_rsp_valid_i(rtr_rsp_valid_i[g]),
      .rtr_rsp_i      (rtr_rsp_i[g]),
      .retire_i       (retire),
      .flush_i        (log_flush),
      .replay_start_i (replay_start),
      .run_i          (replay_run),
      .quiesce_i      (quiesce[g]),
      .defer_i        (defer),
      .defer_main_i   (defer_main),
      .defer_outvote_i(defer_outvote),
      .defer_resync_i (defer_resync),
      .mismatch_i     (group_mismatch_i[g]),
      .main_mismatch_i(core_mismatch_i[g]),
      .nomajority_i   (group_nomajority_i[g]),
      .reissue_i      (reissue),
      .held_i         (rec_hold_o[g]),
      .sleep_i        (slot_sleep_i[g]),
      .skip_retire_i  (skip_retire),
      .skip_drop_i    (skip_drop),
      .skip_apply_i   (skip_apply),
      .rsp_commit_o   (rsp_commit),
      .drained_o      (drained),
      .replaying_o    (replaying[g]),
      .replay_fault_o (replay_fault),
      .entries_o      (entries[g])
    );

    dl_recovery_ctrl #(
      .Cfg(Cfg)
    ) u_ctrl (
      .clk_i,
      .rst_ni,
      .group_idx_i      (dl_hmr_pkg::GroupIdxBits'(g)),
      .group_mode_i     (group_mode_i[g]),
      .report_helper_i  (report_helper),
      .mismatch_i       (group_mismatch_i[g]),
      .main_mismatch_i  (core_mismatch_i[g]),
      .nomajority_i     (group_nomajority_i[g]),
      .sync_req_i       (sync_req_i[g]),
      .sp_write_i       (sp_write_i[g]),
      .sp_write_zero_i  (sp_write_zero_i[g]),
      .slot_asleep_i    (slot_sleep_i[g]),
      .resync_req_i     (resync[g]),
      .defer_triple_i   (defer_triple),
      .capture_o        (capture),
      .accept_o         (accept),
      .check_start_o    (check_start),
      .check_valid_i    (check_valid[g]),
      .check_last_i     (check_last),
      .check_corr_i     (check_corr[g]),
      .check_uncorr_i   (check_uncorr[g]),
      .restore_beat_o   (restore_beat),
      .drained_i        (drained),
      .replaying_i      (replaying[g]),
      .replay_fault_i   (replay_fault),
      .replay_start_o   (replay_start),
      .replay_run_o     (replay_run),
      .log_flush_o      (log_flush),
      .rec_hold_o       (rec_hold_o[g]),
      .rec_clear_o      (rec_clear_o[g]),
      .restore_valid_o  (restore_valid),
      .restore_state_o  (restore_state),
      .group_release_o  (group_release_o[g]),
      .rec_busy_o       (rec_busy_o[g]),
      .rec_held_o       (rec_held_o[g]),
      .sync_fail_o      (sync_fail_o[g]),
      .withdraw_o       (withdraw[g]),
      .quiesce_o        (quiesce[g]),
      .defer_o          (defer),
      .defer_main_o     (defer_main),
      .defer_outvote_o  (defer_outvote),
      .defer_resync_o   (defer_resync),
      .reissue_o        (reissue),
      .skip_count_o     (skip_count),
      .skip_apply_o     (skip_apply),
      .skip_drop_o      (skip_drop),
      .sw_recovery_irq_o(sw_irq[g]),
      .rec_event_valid_o(rec_event_valid_o[g]),
      .rec_event_o      (rec_event_o[g]),
      .state_o          (state[g]),
      .restarts_o       (restarts[g]),
      .cause_o          (cause[g]),
      .cause_lock_o     (cause_lock[g]),
      .done_o           (done[g]),
      .uncorr_found_o   (uncorr_found[g])
    );

    // Write enables of the restore beat; the CSR state and the PC in the first beat only.
    always_comb begin : proc_restore
      restore_g[g]        = set_restore;
      restore_g[g].rf_we  = restore_valid ? set_restore.rf_we : 2'b00;
      restore_g[g].csr_we = restore_state;
      restore_g[g].pc_we  = restore_state;
    end
    assign restore_valid_g[g] = restore_valid;

    // The write count of the set serves only the assertions.
    logic unused_write;
    assign unused_write = write;
  end

  // ---------------------------------------------------------------------------------------------
  // Restore fan-out by membership: pair k = (k, k + N/2), triple k = (k, k + N/3, k + 2N/3)
  // ---------------------------------------------------------------------------------------------

  // The software reload runs: the clear that started it kept every member's registers and CSRs,
  // so the formerly outvoted member differs until the reload has written them (not held again,
  // interrupts masked). From the controller's state flop.
  logic [GroupSlots-1:0] sw_reload;

  for (genvar g = 0; g < GroupSlots; g++) begin : gen_sw_reload
    assign sw_reload[g] = state[g] == RecSwReload;
  end

  for (genvar c = 0; c < NumCores; c++) begin : gen_core
    localparam int unsigned TripleIdx = dl_hmr_pkg::hmr_triple_of(Cfg, c);
    localparam bit InPair = dl_hmr_pkg::hmr_in_pair(Cfg, c);
    localparam int unsigned PairIdx = InPair ? dl_hmr_pkg::hmr_pair_of(Cfg, c) : 0;

    logic from_pair;
    logic from_triple;

    assign from_triple = group_mode_i[TripleIdx] == dl_hmr_pkg::HmrTriple;
    if (InPair) begin : gen_in_pair
      assign from_pair = group_mode_i[PairIdx] == dl_hmr_pkg::HmrDual;
    end else begin : gen_no_pair
      assign from_pair = 1'b0;
    end

    // The outvoted member of a triple: held alone from the cycle after it differs from the vote
    // while no sequence holds the group, no lock runs and no software reload runs, until the
    // clear of every member (or the triple is no longer active). Its majority runs on; the
    // member is restored anyway. In the software reload it differs until the reload has written
    // its state, and must run that reload.
    logic member_hold_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_member_hold
      if (!rst_ni) begin
        member_hold_q <= 1'b0;
      end else begin
        member_hold_q <= from_triple && !rec_clear_o[TripleIdx]
                      && (member_hold_q || (core_mismatch_i[c] && !rec_hold_o[TripleIdx]
                                            && !sync_req_i[TripleIdx]
                                            && !sw_reload[TripleIdx]));
      end
    end

    assign rec_member_hold_o[c] = member_hold_q;

    always_comb begin : proc_restore_select
      restore_valid_o[c] = 1'b0;
      restore_o[c]       = restore_t'(restore_g[PairIdx]);
      if (from_triple) begin
        restore_valid_o[c] = restore_valid_g[TripleIdx];
        restore_o[c]       = restore_t'(restore_g[TripleIdx]);
      end else if (from_pair) begin
        restore_valid_o[c] = restore_valid_g[PairIdx];
      end
    end

    // Main slots only: withdraw while draining, interrupts masked for the whole replay (the
    // first execution took no interrupt before its last logged access) and the software reload
    // (the members' mstatus and mie differ until it writes them), software recovery request to
    // the main core.
    if (c < GroupSlots) begin : gen_main_slot
      assign rec_withdraw_o[c]    = withdraw[c];
      assign irq_mask_o[c]        = replaying[c] || sw_reload[c];
      assign sw_recovery_irq_o[c] = sw_irq[c];
    end else begin : gen_other_slot
      assign rec_withdraw_o[c]    = 1'b0;
      assign irq_mask_o[c]        = 1'b0;
      assign sw_recovery_irq_o[c] = 1'b0;
    end
  end

  // Helper flags and SP writes of the cores that are no main core of a group slot.
  if (NumCores > GroupSlots) begin : gen_unused_cores
    logic unused_cores;
    assign unused_cores = ^{core_helper_i[NumCores-1:GroupSlots], sp_write_i[NumCores-1:GroupSlots],
                            sp_write_zero_i[NumCores-1:GroupSlots]};
  end

  // ---------------------------------------------------------------------------------------------
  // Register target
  // ---------------------------------------------------------------------------------------------

  dl_recovery_regs #(
    .Cfg  (Cfg),
    .req_t(reg_req_t),
    .rsp_t(reg_rsp_t)
  ) u_regs (
    .clk_i,
    .rst_ni,
    .req_valid_i   (reg_req_valid_i),
    .req_ready_o   (reg_req_ready_o),
    .req_i         (reg_req_i),
    .rsp_valid_o   (reg_rsp_valid_o),
    .rsp_ready_i   (reg_rsp_ready_i),
    .rsp_o         (reg_rsp_o),
    .defer_triple_o(defer_triple),
    .resync_o      (resync),
    .state_i       (state),
    .replaying_i   (replaying),
    .entries_i     (entries),
    .restarts_i    (restarts),
    .sw_recovery_i (sw_irq),
    .cause_i       (cause),
    .cause_lock_i  (cause_lock),
    .done_i        (done),
    .uncorr_found_i(uncorr_found),
    .check_valid_i (check_valid),
    .check_corr_i  (check_corr),
    .check_uncorr_i(check_uncorr),
    .irq_host_o
  );

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumCores; c++) begin : gen_assert_core
    localparam int unsigned TripleIdx = dl_hmr_pkg::hmr_triple_of(Cfg, c);
    localparam bit InPair = dl_hmr_pkg::hmr_in_pair(Cfg, c);
    localparam int unsigned PairIdx = InPair ? dl_hmr_pkg::hmr_pair_of(Cfg, c) : 0;
    // A restore write only to a member of a group whose members are held.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     restore_valid_o[c] |-> (rec_hold_o[TripleIdx] && gen_core[c].from_triple)
                                            || (rec_hold_o[PairIdx] && gen_core[c].from_pair))
    else $error("dl_recovery: restore of core %0d outside a held group", c);
    // A member is held alone only in a triple that was active in the cycle before.
    assert property (@(posedge clk_i) disable iff (!rst_ni) rec_member_hold_o[c] |-> $past(
      gen_core[c].from_triple
    ))
    else $error("dl_recovery: member hold of core %0d outside a triple", c);
  end
  for (genvar k = 0; k < NumCores / 3; k++) begin : gen_assert_triple
    logic [2:0] member_hold;
    for (genvar m = 0; m < 3; m++) begin : gen_member
      assign member_hold[m] = rec_member_hold_o[k+m*(NumCores/3)];
    end
    // Two members held alone leave no majority: the whole group is held then.
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      member_hold
    ) > 1 |-> rec_hold_o[k])
    else $error("dl_recovery: two members of triple %0d held alone", k);
  end
  for (genvar g = 0; g < GroupSlots; g++) begin : gen_assert_group
    // No report whose own cycle had core g as a helper is written into set g, retires an entry
    // of slot g's log or is counted as a skipped retire. A registered report is taken in the
    // cycle after the cycle it describes and written in the cycle after that.
    if (RetireOnResponse) begin : gen_assert_report_now
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       gen_group[g].write || gen_group[g].retire |-> !$past(
        core_helper_i[g]
      ))
      else $error("dl_recovery: group slot %0d took a report of a helper cycle", g);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       gen_group[g].skip_retire |-> !core_helper_i[g])
      else $error("dl_recovery: group slot %0d counted a retire of a helper cycle", g);
    end else begin : gen_assert_report_reg
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       gen_group[g].write || gen_group[g].retire |-> !$past(
        core_helper_i[g], 2
      ))
      else $error("dl_recovery: group slot %0d took a report of a helper cycle", g);
      assert property (@(posedge clk_i) disable iff (!rst_ni) gen_group[g].skip_retire |-> !$past(
        core_helper_i[g]
      ))
      else $error("dl_recovery: group slot %0d counted a retire of a helper cycle", g);
    end
    // Independent mode compares nothing: only a lock starts a sequence there.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (group_mode_i[g] == dl_hmr_pkg::HmrIndependent) |-> !rec_hold_o[g]
                     || rec_busy_o[g] || $past(
      rec_busy_o[g]
    ))
    else $error("dl_recovery: group slot %0d held while independent", g);
  end
`endif

endmodule
