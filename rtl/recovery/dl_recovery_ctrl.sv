// dl_recovery_ctrl: recovery sequence controller of one group slot.
// Idle: reports are accepted into the backup set unless this cycle triggers. Triggers: a pair's
// mismatch, a triple without majority, a triple's outvoted member (a helper only unless
// deferred), a replay fault, a RESYNC request, the lock of a new group (sync_req_i). Drain: the
// check beats run; the members are held from the cycle after the trigger (a triple with one
// outvoted member, first trigger or restart while replaying, or RESYNC, only once the check
// found no uncorrectable word: until then its majority runs quiesced, quiesce_o: no new data
// request is forwarded, responses still land, retires are counted for the software path); the
// main slot's parked read is withdrawn until nothing is outstanding.
// Clear: one cycle of synchronous clear. Restore: RestoreBeats beats into every member (CSR state
// and PC in beat 0), release in the last beat, replay of the log from then on. A trigger in
// restore beats RestoreSettleBeats and later, or while the log replays after the release,
// restarts the sequence from the set as it stands (MaxRestarts times, then Held). An
// uncorrectable word: lock -> sync_fail_o and back to idle; an unheld triple -> SwWait (software
// recovery interrupt until SP[g] is written non-zero; once the group sleeps with nothing
// outstanding its members are cleared) -> SwReload (ends when SP[g] is written 0); otherwise
// Held until the group is split.
// Latency: the trigger is late in its cycle and reaches only flops; every output is a flop or
// decoded from state flops, except accept_o (late, into the report stage's accept flop),
// group_release_o (late, one kept gate) and defer_o (late; also given as early terms).
module dl_recovery_ctrl #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     CntBits   = $clog2(dl_recovery_pkg::CheckLanes + 1),
  localparam int unsigned     BeatBits  = dl_recovery_pkg::RestoreBeatBits,
  localparam int unsigned     GroupBits = dl_hmr_pkg::GroupIdxBits
) (
  // clock and reset
  input logic clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  // constant: index of this group slot
  input logic [GroupBits-1:0] group_idx_i,
  // group state from the redundancy unit
  input dl_hmr_pkg::hmr_mode_e group_mode_i,
  input logic report_helper_i,  // core g was a helper in the cycle this report describes
  input logic mismatch_i,  // late
  input logic main_mismatch_i,  // late: core g differs from the vote
  input logic nomajority_i,  // late
  input logic sync_req_i,  // lock of a new group
  input logic sp_write_i,  // SP[g] written by g
  input logic sp_write_zero_i,  // ... with 0
  input logic slot_asleep_i,  // main slot sleeps
  // software requests and policy (register page)
  input logic resync_req_i,  // RESYNC bit g written
  input logic defer_triple_i,
  // backup set
  output logic capture_o,  // early
  output logic accept_o,  // late
  output logic check_start_o,
  input logic check_valid_i,
  input logic check_last_i,
  input logic [CntBits-1:0] check_corr_i,
  input logic [CntBits-1:0] check_uncorr_i,
  output logic [BeatBits-1:0] restore_beat_o,
  // replay log
  input logic drained_i,
  input logic replaying_i,
  input logic replay_fault_i,
  output logic replay_start_o,
  output logic replay_run_o,
  output logic log_flush_o,
  // to the cores and the redundancy unit
  output logic rec_hold_o,
  output logic rec_clear_o,
  output logic restore_valid_o,
  output logic restore_state_o,  // CSR and PC beat
  output logic group_release_o,
  output logic rec_busy_o,
  output logic rec_held_o,
  output logic sync_fail_o,
  output logic withdraw_o,
  output logic quiesce_o,  // flop: forward no new data request of the main slot
  output logic defer_o,  // late: defer the main slot's access granted in this cycle
  output logic defer_main_o,  // early terms of defer_o (dl_recovery_cancel_gate)
  output logic defer_outvote_o,
  output logic defer_resync_o,
  output logic reissue_o,  // forward the deferred access (software path)
  output logic skip_count_o,  // late: the report's retire of this cycle is a skipped retire
  output logic skip_apply_o,  // apply the skipped retires to the log (software path)
  output logic skip_drop_o,  // drop the skipped retires (a start or a clear)
  output logic sw_recovery_irq_o,
  output logic rec_event_valid_o,
  output dl_hmr_pkg::fault_event_t rec_event_o,
  // status for the register page
  output dl_recovery_pkg::rec_state_e state_o,
  output logic [dl_recovery_pkg::RestartBits-1:0] restarts_o,
  output dl_pkg::dl_fault_e cause_o,
  output logic cause_lock_o,
  output logic done_o,  // sequence completed
  output logic uncorr_found_o  // pulse
);

  import dl_recovery_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_recovery_ctrl: invalid configuration");
  end
  if (MaxRestarts >= (1 << RestartBits)) begin : gen_restart_check
    $fatal(1, "dl_recovery_ctrl: MaxRestarts does not fit RestartBits");
  end
  // The release gate takes the last restore beat as a settled one.
  if (RestoreSettleBeats > RestoreBeats - 1) begin : gen_settle_check
    $fatal(1, "dl_recovery_ctrl: RestoreSettleBeats past the last restore beat");
  end

  localparam logic [BeatBits-1:0] LastBeat = BeatBits'(RestoreBeats - 1);
  localparam logic [BeatBits-1:0] SettleBeat = BeatBits'(RestoreSettleBeats);

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------

  rec_state_e                   state_q;
  rec_state_e                   state_d;
  logic       [   BeatBits-1:0] beat_q;
  logic                         hold_q;  // members held (rec_hold_o)
  logic                         hold_d;
  logic                         clear_q;  // synchronous clear this cycle (rec_clear_o)
  logic                         clear_d;
  logic                         lock_q;  // the running sequence is a lock
  logic                         check_done_q;  // the check of this sequence has ended
  logic                         corr_seen_q;  // a word was corrected in this check
  logic                         uncorr_seen_q;  // an uncorrectable word was found in this check
  logic                         saved_q;  // SwWait: SP[g] written non-zero
  logic                         release_q;  // SwReload: SP[g] written 0, release in this cycle
  logic       [RestartBits-1:0] restarts_q;
  logic                         sync_fail_q;
  logic                         quiesce_q;  // majority quiesced during its check (quiesce_o)
  logic                         quiesce_d;

  logic                         grouped;
  logic                         dual;
  logic                         triple;

  assign dual    = group_mode_i == dl_hmr_pkg::HmrDual;
  assign triple  = group_mode_i == dl_hmr_pkg::HmrTriple;
  assign grouped = dual || triple;

  // ---------------------------------------------------------------------------------------------
  // Triggers (late: the mismatch flags end the cycle's compare)
  // ---------------------------------------------------------------------------------------------

  logic trig_compare;  // the group's outputs differ in a way that starts a sequence
  logic hold_later;  // a trigger in idle of a triple whose majority stands: hold after the check
  logic trig_lock;
  logic trig_resync;
  logic trig_fresh;  // a trigger in idle, not replaying
  logic trig_again;  // a second trigger: restore beats after settling, or while replaying
  logic in_settled_restore;

  // The policy defers only an outvoted helper: an outvoted main core held alone would leave the
  // group at a split-lock exit without a clear.
  assign trig_compare = (dual && mismatch_i)
                     || (triple && (nomajority_i || main_mismatch_i
                                    || (mismatch_i && !defer_triple_i)));
  // A lock is requested for one sequence; the cycle after a failed one the request still shows.
  assign trig_lock = sync_req_i && grouped && !sync_fail_q;
  assign trig_resync = resync_req_i && triple;

  assign in_settled_restore = (state_q == RecRestore) && (beat_q >= SettleBeat);

  always_comb begin : proc_triggers
    trig_fresh = 1'b0;
    trig_again = 1'b0;
    if (state_q == RecIdle) begin
      trig_fresh = trig_lock || (!replaying_i && !replay_fault_i && (trig_compare || trig_resync));
      // The replay fault is a flop: it may come in the cycle after the last entry replayed.
      trig_again = !trig_lock && ((replaying_i && trig_compare) || replay_fault_i);
    end else if (in_settled_restore) begin
      trig_again = trig_compare;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Report acceptance: idle, and during software recovery (the majority is intact)
  // ---------------------------------------------------------------------------------------------

  logic capture;

  assign capture   = ((state_q == RecIdle) || (state_q == RecSwWait) || (state_q == RecSwReload))
                  && !report_helper_i;
  assign capture_o = capture;
  always_comb begin : proc_accept
    if (state_q == RecIdle) begin
      accept_o = !(trig_fresh || trig_again);
    end else begin
      accept_o = !nomajority_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Check results of this cycle (decoders on the set's flops)
  // ---------------------------------------------------------------------------------------------

  logic check_done;  // the check has ended, in this cycle or before
  logic check_uncorr;  // ... and found an uncorrectable word
  logic check_corr;

  assign check_done   = check_done_q || (check_valid_i && check_last_i);
  assign check_uncorr = uncorr_seen_q || (check_valid_i && (check_uncorr_i != '0));
  assign check_corr   = corr_seen_q || (check_valid_i && (check_corr_i != '0));

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------

  logic restart;  // start the sequence again from the set as it stands
  logic restart_limit;  // ... but the restarts are used up
  logic start;  // enter RecDrain (first trigger or restart)
  logic go_held;
  logic go_sw_wait;
  logic lock_fail;
  logic sw_clear;  // SwWait: the group saved its state and sleeps, nothing outstanding
  logic split;  // the group left grouped mode: the sequence is abandoned
  logic restore_last;

  assign restart = trig_again;
  assign restart_limit = restart && (restarts_q == RestartBits'(MaxRestarts));
  assign start = trig_fresh || (restart && !restart_limit);
  assign restore_last = (state_q == RecRestore) && (beat_q == LastBeat);
  assign split = !grouped && (state_q != RecIdle);
  // A trigger in idle whose majority stands (one outvoted member, first or while replaying, or
  // RESYNC): the majority is held only after a clean check. A replay fault, no majority and a lock
  // hold at once.
  assign hold_later    = (state_q == RecIdle) && (trig_fresh || (trig_again && !restart_limit))
                      && triple && !nomajority_i && !trig_lock && !replay_fault_i;
  assign sw_clear = (state_q == RecSwWait) && saved_q && slot_asleep_i && drained_i;

  always_comb begin : proc_drain_exit
    go_held    = 1'b0;
    go_sw_wait = 1'b0;
    lock_fail  = 1'b0;
    if ((state_q == RecDrain) && check_done && check_uncorr) begin
      if (lock_q) begin
        lock_fail = 1'b1;
      end else if (triple && !hold_q && !nomajority_i && !replay_fault_i) begin
        go_sw_wait = 1'b1;
      end else begin
        go_held = 1'b1;
      end
    end
  end

  always_comb begin : proc_next_state
    state_d = state_q;
    case (state_q)
      RecIdle: begin
        if (start) begin
          state_d = RecDrain;
        end else if (restart_limit) begin
          state_d = RecHeld;
        end
      end
      RecDrain: begin
        if (lock_fail) begin
          state_d = RecIdle;
        end else if (go_sw_wait) begin
          state_d = RecSwWait;
        end else if (go_held) begin
          state_d = RecHeld;
        end else if (check_done && drained_i) begin
          // Held, or a quiesced majority: then the hold rises with the clear.
          state_d = RecClear;
        end
      end
      RecClear: state_d = RecRestore;
      RecRestore: begin
        if (start) begin
          state_d = RecDrain;
        end else if (restart_limit) begin
          state_d = RecHeld;
        end else if (restore_last) begin
          state_d = RecIdle;
        end
      end
      RecSwWait: begin
        // A replay fault here: the majority, still replaying, left its logged stream.
        if (nomajority_i || replay_fault_i) begin
          state_d = RecHeld;
        end else if (sw_clear) begin
          state_d = RecSwReload;
        end
      end
      RecSwReload: begin
        if (nomajority_i) begin
          state_d = RecHeld;
        end else if (release_q) begin
          state_d = RecIdle;
        end
      end
      RecHeld:  ;
      default:  state_d = RecIdle;
    endcase
    // A group split while its sequence waits (only a held group can be split) ends it.
    if (split) begin
      state_d = RecIdle;
    end
  end

  // Hold: from the cycle after a trigger that needs it, for an unheld triple once its check
  // passed or once a second member differs; kept until the release (or the split); one cycle
  // with the clear that starts a software reload.
  always_comb begin : proc_hold
    hold_d = hold_q;
    if (start) begin
      hold_d = !hold_later;
    end
    if (state_q == RecDrain) begin
      // A replay fault of a quiesced majority (it left its logged stream) makes the sequence a
      // held one.
      if (nomajority_i || replay_fault_i || (check_done && !check_uncorr)) begin
        hold_d = 1'b1;
      end
      if (lock_fail || go_sw_wait) begin
        hold_d = 1'b0;
      end
    end
    if (restore_last && !start) begin
      hold_d = 1'b0;
    end
    if (state_d == RecHeld) begin
      hold_d = 1'b1;
    end
    if (state_q == RecSwWait) begin
      hold_d = sw_clear || nomajority_i || replay_fault_i;
    end
    if (state_q == RecSwReload) begin
      hold_d = nomajority_i;
    end
    if (split) begin
      hold_d = 1'b0;
    end
  end

  assign clear_d   = ((state_q == RecDrain) && (state_d == RecClear)) || sw_clear;
  // The majority of an unheld triple in its drain forwards no new access, so that nothing is
  // outstanding when its check ends; it is never held, so it keeps its state for the software
  // path.
  assign quiesce_d = (state_d == RecDrain) && !hold_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      state_q     <= RecIdle;
      hold_q      <= 1'b0;
      clear_q     <= 1'b0;
      sync_fail_q <= 1'b0;
      quiesce_q   <= 1'b0;
    end else begin
      state_q     <= state_d;
      hold_q      <= hold_d;
      clear_q     <= clear_d && !split;
      sync_fail_q <= lock_fail;
      quiesce_q   <= quiesce_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_beat
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (state_q != RecRestore) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // Check bookkeeping: cleared at every start, collected over the beats.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_check
    if (!rst_ni) begin
      check_done_q  <= 1'b0;
      corr_seen_q   <= 1'b0;
      uncorr_seen_q <= 1'b0;
    end else if (start) begin
      check_done_q  <= 1'b0;
      corr_seen_q   <= 1'b0;
      uncorr_seen_q <= 1'b0;
    end else if (state_q == RecDrain) begin
      check_done_q  <= check_done;
      corr_seen_q   <= check_corr;
      uncorr_seen_q <= check_uncorr;
    end
  end

  // Sequence kind, restarts and software-recovery progress.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_sequence
    if (!rst_ni) begin
      lock_q     <= 1'b0;
      restarts_q <= '0;
      saved_q    <= 1'b0;
      release_q  <= 1'b0;
    end else begin
      if (trig_fresh) begin
        lock_q     <= trig_lock;
        restarts_q <= '0;
      end else if (start) begin
        lock_q     <= lock_q || trig_lock;
        restarts_q <= restarts_q + 1'b1;
      end
      if (state_q != RecSwWait) begin
        saved_q <= 1'b0;
      end else if (sp_write_i && !sp_write_zero_i) begin
        saved_q <= 1'b1;
      end
      release_q <= (state_q == RecSwReload) && !release_q && sp_write_i && sp_write_zero_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Cause of the last sequence and fault events
  // ---------------------------------------------------------------------------------------------

  dl_pkg::dl_fault_e cause_q;
  logic              cause_lock_q;
  dl_pkg::dl_fault_e start_code;

  always_comb begin : proc_start_code
    start_code = dl_pkg::FaultNone;
    if (trig_lock) begin
      start_code = dl_pkg::FaultNone;
    end else if (trig_again) begin
      start_code = (replay_fault_i && !trig_compare) ? dl_pkg::FaultReplay
                                                     : dl_pkg::FaultRecoveryAgain;
    end else if (trig_compare) begin
      start_code = dual ? dl_pkg::FaultDualMismatch : dl_pkg::FaultTripleOutvote;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cause
    if (!rst_ni) begin
      cause_q      <= dl_pkg::FaultNone;
      cause_lock_q <= 1'b0;
    end else if (start) begin
      cause_q      <= start_code;
      cause_lock_q <= trig_fresh ? trig_lock : (lock_q || trig_lock);
    end
  end

  // One event per cycle: the recovery unit's own codes (the redundancy unit logs mismatches).
  logic              event_valid_d;
  dl_pkg::dl_fault_e event_code_d;

  always_comb begin : proc_event
    event_valid_d = 1'b0;
    event_code_d  = dl_pkg::FaultNone;
    if ((state_q == RecDrain) && check_done && !check_done_q) begin
      if (check_uncorr) begin
        event_valid_d = 1'b1;
        event_code_d  = dl_pkg::FaultBackupUncorr;
      end else if (check_corr) begin
        event_valid_d = 1'b1;
        event_code_d  = dl_pkg::FaultBackupCorr;
      end
    end else if (trig_again) begin
      event_valid_d = 1'b1;
      event_code_d  = start_code;
    end else if (((state_q == RecSwWait) || (state_q == RecSwReload)) && nomajority_i) begin
      event_valid_d = 1'b1;
      event_code_d  = dl_pkg::FaultRecoveryAgain;
    end else if ((state_q == RecSwWait) && replay_fault_i) begin
      event_valid_d = 1'b1;
      event_code_d  = dl_pkg::FaultReplay;
    end
  end

  logic              event_valid_q;
  dl_pkg::dl_fault_e event_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_event_q
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_code_q  <= dl_pkg::FaultNone;
    end else begin
      event_valid_q <= event_valid_d;
      event_code_q  <= event_code_d;
    end
  end

  assign rec_event_valid_o = event_valid_q;
  assign rec_event_o.code = event_code_q;
  assign rec_event_o.core = dl_hmr_pkg::CoreIdxBits'(group_idx_i);
  assign rec_event_o.group = group_idx_i;
  assign rec_event_o.multi = 1'b0;
  assign rec_event_o.members = '0;

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  assign check_start_o = start;
  assign restore_beat_o = beat_q;
  assign replay_start_o = restore_last && !start && !restart_limit;
  assign replay_run_o = (state_q == RecIdle) && !hold_q;
  assign log_flush_o = sw_clear || split;
  assign rec_hold_o = hold_q;
  assign rec_clear_o = clear_q;
  assign restore_valid_o = state_q == RecRestore;
  assign restore_state_o = (state_q == RecRestore) && (beat_q == '0);
  // The release in one kept gate from the late compare flags: in the last restore beat (a
  // settled beat) no start and no restart limit is the same as no compare trigger.
  dl_recovery_release_gate u_release_gate (
    .sw_release_i   ((state_q == RecSwReload) && release_q),
    .last_beat_i    (restore_last),
    .dual_i         (dual),
    .triple_i       (triple),
    .outvote_i      (triple && !defer_triple_i),
    .mismatch_i     (mismatch_i),
    .main_mismatch_i(main_mismatch_i),
    .nomajority_i   (nomajority_i),
    .y_o            (group_release_o)
  );
  assign rec_busy_o = state_q != RecIdle;
  assign rec_held_o = state_q == RecHeld;
  assign sync_fail_o = sync_fail_q;
  assign withdraw_o = (state_q == RecDrain) || (state_q == RecHeld);
  assign quiesce_o = quiesce_q;
  // While the log replays nothing reaches the router, so nothing is deferred.
  assign defer_o = hold_later && !replaying_i;
  // The same function as early terms that meet the late compare flags in one gate (the cancel
  // toward the router is due early): outside the replay, in idle, for a triple with no lock
  // request and no replay fault, the trigger of a triple whose majority stands.
  logic defer_base;

  assign defer_base      = (state_q == RecIdle) && triple && !trig_lock && !replay_fault_i
                        && !replaying_i;
  assign defer_main_o = defer_base;
  assign defer_outvote_o = defer_base && !defer_triple_i;
  assign defer_resync_o = defer_base && trig_resync;
  assign skip_count_o = hold_later || quiesce_q;
  assign skip_apply_o = state_q == RecSwWait;
  assign skip_drop_o = start || clear_q;
  assign reissue_o = state_q == RecSwWait;
  assign sw_recovery_irq_o = (state_q == RecSwWait) && !saved_q;
  assign state_o = state_q;
  assign restarts_o = restarts_q;
  assign cause_o = cause_q;
  assign cause_lock_o = cause_lock_q;
  assign done_o = group_release_o;
  assign uncorr_found_o = event_valid_q && (event_code_q == dl_pkg::FaultBackupUncorr);

`ifndef SYNTHESIS
  // The state is one of the encoded states.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q inside {RecIdle, RecDrain, RecClear, RecRestore, RecSwWait,
                                   RecSwReload, RecHeld})
  else $error("dl_recovery_ctrl: state not encoded");
  // The clear comes with the hold.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_clear_o |-> rec_hold_o)
  else $error("dl_recovery_ctrl: clear without hold");
  // Clear and restore only in their states; the members are held throughout.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q inside {RecClear, RecRestore}) |-> rec_hold_o)
  else $error("dl_recovery_ctrl: clear or restore without hold");
  // The drain ends with nothing outstanding.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == RecDrain) && (state_d == RecClear) |-> drained_i)
  else $error("dl_recovery_ctrl: drain ended with an access outstanding");
  // The hold rises in the cycle after a trigger that needs it.
  assert property (@(posedge clk_i) disable iff (!rst_ni) start && !hold_later |=> rec_hold_o)
  else $error("dl_recovery_ctrl: hold not raised after a trigger");
  // No report is taken while a sequence runs (drain to restore, held).
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q inside {RecDrain, RecClear, RecRestore, RecHeld}) |-> !capture_o)
  else $error("dl_recovery_ctrl: report captured during a sequence");
  // Quiesced only in the drain of an unheld group.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   quiesce_o |-> (state_q == RecDrain) && !rec_hold_o)
  else $error("dl_recovery_ctrl: quiesced outside an unheld drain");
  // A drain without the hold is always quiesced.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == RecDrain) && !rec_hold_o |-> quiesce_o)
  else $error("dl_recovery_ctrl: unheld drain not quiesced");
  // The check is started only from idle or a restore beat.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check_start_o |-> (state_q inside {RecIdle, RecRestore}))
  else $error("dl_recovery_ctrl: check started in the wrong state");
  // The kept release gate gives the release of the sequence.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   group_release_o == ((restore_last && !start && !restart_limit)
                                       || ((state_q == RecSwReload) && release_q)))
  else $error("dl_recovery_ctrl: release gate differs from the sequence's release");
  // The early terms of the deferral with the late compare flags give the deferral.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   defer_o == (!nomajority_i && ((defer_main_o && main_mismatch_i)
                                                 || (defer_outvote_o && mismatch_i)
                                                 || defer_resync_o)))
  else $error("dl_recovery_ctrl: deferral differs from its early terms");
`endif

endmodule
