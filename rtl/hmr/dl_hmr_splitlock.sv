// dl_hmr_splitlock: mode and split-lock state machine of one group slot of the redundancy unit.
// Holds the active mode of the slot (pair Slot or triple Slot, never both) and the split-lock
// state: IDLE, ENTRY (helper interrupts out, waiting for every member to meet), SYNC (locked, the
// recovery unit copies the main core's state into every member) and EXIT (an exit accepted during
// a sequence, applied after its release). It decides every accepted mode request of the slot
// (dl_hmr_regs has already rejected overlaps and entries not requested by the main core), locks a
// pending group once every member sleeps with its slot idle and every helper has saved, ends the
// lock at group_release_i or aborts it at sync_fail_i, and names the cores to clear, to mark
// returning and to clear the reservation of. An exit while mismatch_i is high (dl_hmr's
// registered flag: the group's outputs of the cycle before may start a recovery sequence) waits
// in EXIT: applied in the next cycle unless a sequence has started, else at its release.
// exit_o names the cycle an exit is applied outside a sequence's release (from flops and the
// request, not from the release).
// Latency: a request or lock in cycle t changes the mode, the state and helper_irq_o from t + 1;
// clear_o, returning_o and resv_clear_o are combinational in cycle t (dl_hmr registers them);
// group_event_o is a registered one-cycle pulse.
module dl_hmr_splitlock #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  parameter  int unsigned     Slot     = 0,
  localparam int unsigned     NumCores = Cfg.NumCores
) (
  // clock and reset
  input  logic                                 clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                                 rst_ni,
  // verilator lint_on SYNCASYNCNET
  // accepted mode request of this slot, in its acceptance cycle (dl_hmr_regs)
  input  logic                                 req_valid_i,
  input  logic                                 req_triple_i,      // TRIPLE_MODE[Slot], else pair
  input  logic                                 req_en_i,
  input  logic                                 req_main_i,        // requester is core slot Slot
  // group state (dl_hmr)
  input  logic                                 pair_started_i,    // a member of pair Slot started
  input  logic                                 triple_started_i,
  input  logic                                 held_i,            // active group held (mismatch)
  input  logic                                 mismatch_i,        // a sequence may start
  input  logic                  [NumCores-1:0] core_meet_i,       // asleep, no wake, slot idle
  input  logic                  [NumCores-1:0] sp_saved_i,        // core i wrote SP[i] non-zero
  // recovery unit, group slot Slot
  input  logic                                 rec_busy_i,
  input  logic                                 rec_held_i,
  input  logic                                 sync_fail_i,
  input  logic                                 group_release_i,
  // mode and state
  output logic                                 pair_active_o,
  output logic                                 triple_active_o,
  output logic                                 pair_next_o,       // mode of the next cycle
  output logic                                 triple_next_o,
  output dl_hmr_pkg::sl_state_e                state_o,
  output logic                                 state_triple_o,    // kind of the ENTRY/SYNC/EXIT
  output logic                                 aborted_pair_o,
  output logic                                 aborted_triple_o,
  output logic                                 lock_o,            // locked: hold, sync request
  output logic                                 exit_o,            // exit applied, no release
  // per core
  output logic                  [NumCores-1:0] helper_irq_o,
  output logic                  [NumCores-1:0] saved_o,
  output logic                  [NumCores-1:0] pending_o,         // members of the ENTRY
  output logic                  [NumCores-1:0] clear_o,           // clear from the next cycle
  output logic                  [NumCores-1:0] returning_o,       // become returning
  output logic                  [NumCores-1:0] resv_clear_o,      // reservation clear next cycle
  // group event (event line EvLineGroup0 + Slot)
  output logic                                 group_event_o
);

  import dl_hmr_pkg::*;

  localparam int unsigned NumPairs = dl_pkg::dl_num_pairs(Cfg);
  localparam int unsigned NumTriples = dl_pkg::dl_num_triples(Cfg);
  localparam bit HasTriple = Slot < NumTriples;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_hmr_splitlock: invalid configuration");
  end
  if (Slot >= NumPairs) begin : gen_slot_check
    $fatal(1, "dl_hmr_splitlock: Slot must name a pair");
  end

  typedef logic [NumCores-1:0] core_mask_t;

  function automatic core_mask_t pair_mask();
    core_mask_t m;
    m = '0;
    for (int unsigned i = 0; i < 2; i++) m[dl_pkg::dl_pair_member(Cfg, Slot, i)] = 1'b1;
    return m;
  endfunction

  function automatic core_mask_t triple_mask();
    core_mask_t m;
    m = '0;
    if (HasTriple) begin
      for (int unsigned i = 0; i < TripleMembers; i++) begin
        m[dl_pkg::dl_triple_member(Cfg, Slot, i)] = 1'b1;
      end
    end
    return m;
  endfunction

  localparam core_mask_t MainMask = core_mask_t'(1) << Slot;
  localparam core_mask_t PairMask = pair_mask();
  localparam core_mask_t TripleMask = triple_mask();
  localparam core_mask_t PairHelpers = PairMask & ~MainMask;
  localparam core_mask_t TripleHelpers = TripleMask & ~MainMask;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------

  logic       pair_act_q;
  logic       triple_act_q;
  sl_state_e  state_q;
  logic       kind_q;  // 1: the ENTRY, SYNC or EXIT concerns the triple
  logic       lock_q;
  core_mask_t saved_q;
  core_mask_t irq_q;
  logic       aborted_pair_q;
  logic       aborted_triple_q;
  logic       event_q;

  logic       pair_act_d;
  logic       triple_act_d;
  sl_state_e  state_d;
  logic       kind_d;
  logic       lock_d;
  core_mask_t saved_d;
  core_mask_t irq_d;
  logic       aborted_pair_d;
  logic       aborted_triple_d;
  logic       event_d;

  // ---------------------------------------------------------------------------------------------
  // Request decode (redundancy unit document, Mode requests: cases 2 to 11; 1 and 5 are
  // rejected in dl_hmr_regs and never arrive)
  // ---------------------------------------------------------------------------------------------

  logic       active;  // the slot has an active group
  logic       tgt_active;  // the requested kind is active
  logic       tgt_pending;  // the requested kind has an entry pending
  logic       tgt_started;
  logic       held_any;  // the active group is held with no release to come
  logic       req_keep;  // 2: EN = 1 to an active or pending group
  logic       req_form;  // 3: EN = 1, not started: active at once
  logic       req_entry;  // 4: EN = 1, started, from the main core: entry starts
  logic       req_abort;  // 6: EN = 0 during ENTRY
  logic       req_defer;  // 7: EN = 0 during a lock or a recovery sequence
  logic       req_split_held;  // 9: EN = 0 to a held group: every member cleared
  logic       req_quiet;  // 8: EN = 0 to a group that has not started: no clear
  logic       req_exit;  // 10: EN = 0: exit, helpers cleared
  logic       req_exit_wait;  // 10 in a mismatch cycle: exit pending until the sequence ends
  logic       exit_any;

  assign active      = pair_act_q || triple_act_q;
  assign tgt_active  = req_triple_i ? triple_act_q : pair_act_q;
  assign tgt_pending = (state_q == SlEntry) && (kind_q == req_triple_i);
  assign tgt_started = req_triple_i ? triple_started_i : pair_started_i;
  assign held_any    = rec_held_i || (held_i && !rec_busy_i);

  always_comb begin : proc_request
    req_keep = req_valid_i && req_en_i && (tgt_active || tgt_pending);
    req_form = req_valid_i && req_en_i && !tgt_active && !tgt_pending && !tgt_started;
    req_entry = req_valid_i && req_en_i && !tgt_active && !tgt_pending && tgt_started && req_main_i;
    req_abort = req_valid_i && !req_en_i && tgt_pending;
    req_defer = req_valid_i && !req_en_i && tgt_active && !rec_held_i && (lock_q || rec_busy_i);
    req_split_held = req_valid_i && !req_en_i && tgt_active && !req_defer && held_any;
    req_quiet = req_valid_i && !req_en_i && tgt_active && !req_defer && !held_any && !tgt_started;
    exit_any = req_valid_i && !req_en_i && tgt_active && !req_defer && !held_any && tgt_started;
    // The recovery sequence of this cycle's mismatch starts in the next cycle: the main core may
    // be the differing member, and the exit would continue it without a clear.
    req_exit = exit_any && !mismatch_i;
    req_exit_wait = exit_any && mismatch_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Lock, end of the lock, exit
  // ---------------------------------------------------------------------------------------------

  core_mask_t kind_members;  // members of the pending or locking kind
  core_mask_t kind_helpers;
  core_mask_t active_members;
  core_mask_t active_helpers;
  logic       do_lock;
  logic       lock_fail;
  logic       release_end;  // a sequence of the active group ended
  logic       exit_now;  // exit applied this cycle: helpers cleared, independent next cycle
  logic       exit_quiet;  // ... outside a sequence's release

  assign kind_members = kind_q ? TripleMask : PairMask;
  assign kind_helpers = kind_q ? TripleHelpers : PairHelpers;
  assign active_members = triple_act_q ? TripleMask : (pair_act_q ? PairMask : '0);
  assign active_helpers = triple_act_q ? TripleHelpers : (pair_act_q ? PairHelpers : '0);

  // The unit locks in the first cycle in which every member sleeps without a wake and with its
  // slot idle, every helper has saved and the recovery unit is idle. A request in that cycle is
  // decided first; the lock then waits for the next cycle.
  assign do_lock = (state_q == SlEntry) && !req_valid_i && !rec_busy_i
                && ((core_meet_i & kind_members) == kind_members)
                && ((saved_q & kind_helpers) == kind_helpers);

  assign lock_fail = lock_q && sync_fail_i;
  assign release_end = active && group_release_i && !lock_fail;
  // An exit request in the release cycle of a sequence is applied at once, as a pending one is;
  // a pending exit with no sequence running (none started after its mismatch cycle) is applied.
  // exit_quiet: the exits outside a sequence's release (a request, a pending exit with no
  // sequence), which depend on no input of the recovery unit's release: dl_hmr does not count
  // the compare in their cycle. At a release the recovery unit decides on that cycle's compare.
  assign exit_quiet = req_exit
                   || ((state_q == SlExit) && !rec_busy_i && !lock_q && !req_valid_i
                       && !mismatch_i);
  assign exit_now = exit_quiet || (req_defer && group_release_i)
                 || (release_end && (state_q == SlExit));

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------

  always_comb begin : proc_mode_next
    pair_act_d   = pair_act_q;
    triple_act_d = triple_act_q;
    if (req_form) begin
      pair_act_d   = !req_triple_i;
      triple_act_d = req_triple_i;
    end
    if (do_lock) begin
      pair_act_d   = !kind_q;
      triple_act_d = kind_q;
    end
    if (req_quiet || req_split_held || exit_now || lock_fail) begin
      pair_act_d   = 1'b0;
      triple_act_d = 1'b0;
    end
  end

  always_comb begin : proc_state_next
    state_d = state_q;
    kind_d  = kind_q;
    lock_d  = lock_q && !group_release_i && !sync_fail_i;
    if (req_entry) begin
      state_d = SlEntry;
      kind_d  = req_triple_i;
    end
    if (req_abort) begin
      state_d = SlIdle;
    end
    if (do_lock) begin
      state_d = SlSync;
      lock_d  = 1'b1;
    end
    if ((req_defer && !group_release_i) || req_exit_wait) begin
      state_d = SlExit;
      kind_d  = req_triple_i;
    end
    if (lock_q && group_release_i && (state_q == SlSync)) begin
      state_d = SlIdle;
    end
    if (req_quiet || req_split_held || exit_now || lock_fail) begin
      state_d = SlIdle;
      lock_d  = 1'b0;
    end
  end

  // A helper is saved by its own non-zero write to its SP register while the entry is pending;
  // its interrupt is up from the cycle after the entry starts until the cycle after that write.
  always_comb begin : proc_helpers_next
    saved_d = '0;
    irq_d   = '0;
    if (state_d == SlEntry) begin
      if (state_q == SlEntry) begin
        saved_d = (saved_q | sp_saved_i) & (kind_d ? TripleHelpers : PairHelpers);
      end
      irq_d = (kind_d ? TripleHelpers : PairHelpers) & ~saved_d;
    end
  end

  // ABORTED of a kind: set by an abort of its entry or a failed lock, cleared by the next
  // accepted request of that kind.
  always_comb begin : proc_aborted_next
    aborted_pair_d   = aborted_pair_q;
    aborted_triple_d = aborted_triple_q;
    if (req_valid_i && !req_triple_i) aborted_pair_d = 1'b0;
    if (req_valid_i && req_triple_i) aborted_triple_d = 1'b0;
    if (req_abort || lock_fail) begin
      if (kind_q) aborted_triple_d = 1'b1;
      else aborted_pair_d = 1'b1;
    end
  end

  // The group event: every change of the active mode except the lock, whose event comes with
  // the release of its sequence; every release; an abort.
  assign event_d = req_form || req_quiet || req_split_held || exit_now || lock_fail || req_abort
                || release_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      pair_act_q       <= 1'b0;
      triple_act_q     <= 1'b0;
      state_q          <= SlIdle;
      kind_q           <= 1'b0;
      lock_q           <= 1'b0;
      saved_q          <= '0;
      irq_q            <= '0;
      aborted_pair_q   <= 1'b0;
      aborted_triple_q <= 1'b0;
      event_q          <= 1'b0;
    end else begin
      pair_act_q       <= pair_act_d;
      triple_act_q     <= triple_act_d && HasTriple;
      state_q          <= state_d;
      kind_q           <= kind_d && HasTriple;
      lock_q           <= lock_d;
      saved_q          <= saved_d;
      irq_q            <= irq_d;
      aborted_pair_q   <= aborted_pair_d;
      aborted_triple_q <= aborted_triple_d && HasTriple;
      event_q          <= event_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  assign pair_active_o    = pair_act_q;
  assign triple_active_o  = triple_act_q;
  assign state_o          = state_q;
  assign state_triple_o   = kind_q;
  assign aborted_pair_o   = aborted_pair_q;
  assign aborted_triple_o = aborted_triple_q;
  assign lock_o           = lock_q;
  assign exit_o           = exit_quiet;
  assign helper_irq_o     = irq_q;
  assign saved_o          = saved_q;
  assign group_event_o    = event_q;
  assign pending_o        = (state_q == SlEntry) ? kind_members : '0;
  // The mode of the next cycle, for the registered selects of dl_hmr (loaded in the same edge).
  assign pair_next_o      = pair_act_d;
  assign triple_next_o    = triple_act_d && HasTriple;

  // Clears: the helpers at an exit and at a failed lock (the main core keeps its own state),
  // every member at the split of a held group.
  always_comb begin : proc_clear
    clear_o = '0;
    if (exit_now) clear_o = active_helpers;
    if (lock_fail) clear_o = kind_helpers;
    if (req_split_held) clear_o = active_members;
  end

  // An aborted entry: the helpers that have saved (or save now) boot and reload once they sleep.
  assign returning_o = req_abort ? ((saved_q | sp_saved_i) & kind_helpers) : '0;

  // Every change of the active mode and every release clears the members' reservations.
  always_comb begin : proc_resv
    resv_clear_o = '0;
    if (req_form) resv_clear_o = req_triple_i ? TripleMask : PairMask;
    if (do_lock) resv_clear_o = kind_members;
    if (req_quiet || req_split_held || exit_now || lock_fail || release_end) begin
      resv_clear_o = active_members;
    end
  end

`ifndef SYNTHESIS
  // The states are encoded; a slot has at most one active kind, never a triple it lacks.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {SlIdle, SlEntry, SlSync, SlExit})
  else $error("dl_hmr_splitlock %0d: state not encoded", Slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pair_act_q && triple_act_q))
  else $error("dl_hmr_splitlock %0d: pair and triple active", Slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni) HasTriple || !triple_act_q)
  else $error("dl_hmr_splitlock %0d: triple active in a slot without one", Slot);
  // ENTRY only with the group inactive; SYNC only with it active and locked.
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == SlEntry |-> !active)
  else $error("dl_hmr_splitlock %0d: entry pending with a group active", Slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SlSync |-> lock_q && (kind_q ? triple_act_q : pair_act_q))
  else $error("dl_hmr_splitlock %0d: SYNC without the locked group active", Slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_q |-> active)
  else $error("dl_hmr_splitlock %0d: lock without an active group", Slot);
  // The helper interrupt only in ENTRY and only to an unsaved helper of the pending kind.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_q != '0 |-> state_q == SlEntry && (irq_q & ~kind_helpers) == '0 && (irq_q & saved_q) == '0)
  else $error("dl_hmr_splitlock %0d: helper interrupt outside an entry", Slot);
  // A lock only with every member asleep, saved and idle and the recovery unit idle.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_lock |-> (core_meet_i & kind_members) == kind_members
             && (saved_q & kind_helpers) == kind_helpers && !rec_busy_i)
  else $error("dl_hmr_splitlock %0d: lock without every member met", Slot);
  // Requests that dl_hmr_regs rejects never arrive: an entry is requested by the main core.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_en_i && !tgt_active && !tgt_pending && tgt_started |-> req_main_i)
  else $error("dl_hmr_splitlock %0d: entry not requested by the main core", Slot);
  // At most one decision per request.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    {
      req_keep,
      req_form,
      req_entry,
      req_abort,
      req_defer,
      req_split_held,
      req_quiet,
      req_exit,
      req_exit_wait
    }
  ))
  else $error("dl_hmr_splitlock %0d: request decoded twice", Slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> (|{req_keep, req_form, req_entry, req_abort, req_defer, req_split_held,
                       req_quiet, req_exit, req_exit_wait}) || (!req_en_i && !tgt_active
                                                                && !tgt_pending))
  else $error("dl_hmr_splitlock %0d: request not decoded", Slot);
`endif

endmodule
