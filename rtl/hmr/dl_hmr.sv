// dl_hmr: redundancy unit between the cores and their core slots.
// Groups: pair k = (k, k + N/2), triple k = (k, k + N/3, k + 2N/3); the lowest core is the main
// core and names the group slot. One split-lock state machine per group slot (dl_hmr_splitlock)
// holds its mode and forms and splits groups of running cores. In a group every member receives
// the main slot's input bundle in the same cycle, bit for bit (dl_hmr_fanout; the hart ID is the
// main core's); helper slots receive an idle bundle. A triple's main slot carries the bitwise
// majority of the members (dl_hmr_triple), a pair's the main core's bundle gated by the full
// check (dl_hmr_pair): where the copies differ nothing leaves but a data request, cancelled late
// in its grant cycle; the data request valid itself takes no compare (dl_hmr_slot_out). Only
// this cancel and the hold of the cores (the held state, the per-core hold flop of
// dl_hmr_core_state) act on the members' compare in its own cycle; the split-lock exit and the
// fault log take it registered, and it does not count in the cycle an exit is applied. A group
// that differs is held until group_release_i or its split. Faults go to the log and the group
// slot's fault output (dl_hmr_fault_log).
// Latency: combinational between cores and slots; mode, split-lock, held, started and clear
// state, helper interrupts, group events, fault outputs and irq_host_o are registered. Register
// port: valid/ready, response one cycle later. Every datapath select is a flop loaded with the
// decode of the next mode, so the request, grant and hold paths start at flops.
module dl_hmr #(
  parameter  dl_pkg::dl_cfg_t Cfg           = dl_pkg::DlCfgFlowOffload,
  parameter  type             core_out_t    = dl_hmr_pkg::core_out_t,
  parameter  type             core_in_t     = dl_hmr_pkg::core_in_t,
  parameter  type             reg_req_t     = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t     = dl_pkg::dl_reg_rsp_t,
  parameter  int unsigned     FaultLogDepth = 8,
  localparam int unsigned     NumCores      = Cfg.NumCores,
  localparam int unsigned     GroupSlots    = dl_pkg::dl_group_slots(Cfg),
  localparam type             fault_event_t = dl_hmr_pkg::fault_event_t
) (
  // clock and reset
  input  logic                                   clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                                   rst_ni,
  // verilator lint_on SYNCASYNCNET
  // core side
  input  core_out_t             [  NumCores-1:0] core_out_i,
  output core_in_t              [  NumCores-1:0] core_in_o,
  output logic                  [  NumCores-1:0] core_hold_o,
  output logic                  [  NumCores-1:0] core_clear_o,
  // slot side
  output core_out_t             [  NumCores-1:0] slot_out_o,
  input  core_in_t              [  NumCores-1:0] slot_in_i,
  // register target (page PageHmr)
  input  logic                                   reg_req_valid_i,
  output logic                                   reg_req_ready_o,
  input  reg_req_t                               reg_req_i,
  output logic                                   reg_rsp_valid_o,
  input  logic                                   reg_rsp_ready_i,
  output reg_rsp_t                               reg_rsp_o,
  // group state for other units
  output dl_hmr_pkg::hmr_mode_e [GroupSlots-1:0] group_mode_o,
  output logic                  [  NumCores-1:0] core_helper_o,
  output logic                  [  NumCores-1:0] resv_clear_o,
  output logic                  [GroupSlots-1:0] group_mismatch_o,
  output logic                  [  NumCores-1:0] core_mismatch_o,
  output logic                  [GroupSlots-1:0] group_nomajority_o,
  // split-lock: helper interrupts (to dl_event), group events, lock and SP writes (to dl_recovery)
  output logic                  [  NumCores-1:0] helper_irq_o,
  output logic                  [GroupSlots-1:0] group_event_o,
  output logic                  [GroupSlots-1:0] sync_req_o,
  output logic                  [  NumCores-1:0] sp_write_o,
  output logic                  [  NumCores-1:0] sp_write_zero_o,
  // from the recovery unit, per group slot
  input  logic                  [GroupSlots-1:0] rec_hold_i,
  input  logic                  [GroupSlots-1:0] rec_clear_i,
  input  logic                  [  NumCores-1:0] rec_member_hold_i,   // outvoted member alone
  input  logic                  [GroupSlots-1:0] rec_busy_i,
  input  logic                  [GroupSlots-1:0] rec_held_i,
  input  logic                  [GroupSlots-1:0] sync_fail_i,
  input  logic                  [GroupSlots-1:0] group_release_i,
  input  logic                  [GroupSlots-1:0] rec_event_valid_i,
  input  fault_event_t          [GroupSlots-1:0] rec_event_i,
  // fault reporting
  output logic                  [GroupSlots-1:0] fault_valid_o,
  output dl_pkg::dl_fault_e     [GroupSlots-1:0] fault_code_o,
  output logic                                   irq_host_o
);

  import dl_hmr_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_hmr: invalid configuration");
  end
  if (FaultLogDepth < 2 || FaultLogDepth > MaxFaultLogDepth) begin : gen_depth_check
    $fatal(1, "dl_hmr: FaultLogDepth must be 2 to MaxFaultLogDepth");
  end

  localparam int unsigned NumPairs = dl_pkg::dl_num_pairs(Cfg);
  localparam int unsigned NumTriples = dl_pkg::dl_num_triples(Cfg);
  localparam int unsigned CountBits = $clog2(FaultLogDepth + 1);

  // ---------------------------------------------------------------------------------------------
  // Split-lock state machines (one per group slot): modes and split-lock state
  // ---------------------------------------------------------------------------------------------

  logic      [  NumPairs-1:0]               pair_en;
  logic      [NumTriples-1:0]               triple_en;
  logic      [GroupSlots-1:0]               slot_triple_active;
  logic      [GroupSlots-1:0]               mode_req;
  logic                                     mode_req_triple;
  logic                                     mode_req_en;
  logic                                     mode_req_main;
  sl_state_e [GroupSlots-1:0]               sl_state;
  logic      [GroupSlots-1:0]               sl_triple;
  logic      [GroupSlots-1:0]               aborted_pair;
  logic      [GroupSlots-1:0]               slot_aborted_triple;
  logic      [GroupSlots-1:0]               lock;
  logic      [GroupSlots-1:0]               sl_exit;  // an exit is applied this cycle
  logic      [GroupSlots-1:0][NumCores-1:0] sl_helper_irq;
  logic      [GroupSlots-1:0][NumCores-1:0] sl_saved;
  logic      [GroupSlots-1:0][NumCores-1:0] sl_pending;
  logic      [GroupSlots-1:0][NumCores-1:0] sl_clear;
  logic      [GroupSlots-1:0][NumCores-1:0] sl_returning;
  logic      [GroupSlots-1:0][NumCores-1:0] sl_resv_clear;
  logic      [GroupSlots-1:0]               slot_held;  // held state of the slot
  logic      [  NumPairs-1:0]               pair_started;
  logic      [NumTriples-1:0]               triple_started;
  logic      [  NumCores-1:0]               core_meet;
  logic      [  NumCores-1:0]               sp_saved;
  logic      [GroupSlots-1:0]               seq_busy;  // recovery or lock sequence
  logic      [GroupSlots-1:0]               sl_mismatch;  // a sequence may start now (late)
  logic      [GroupSlots-1:0]               sl_mismatch_q;  // ... registered compare flag
  logic      [GroupSlots-1:0]               seq_hold;  // members held by a sequence
  // Next state of the modes, for the registered selects below.
  logic      [  NumPairs-1:0]               pair_en_next;
  logic      [NumTriples-1:0]               triple_en_next;
  logic      [GroupSlots-1:0]               slot_triple_next;

  for (genvar g = 0; g < GroupSlots; g++) begin : gen_splitlock
    logic triple_started_g;
    if (g < NumTriples) begin : gen_has_triple
      assign triple_started_g = triple_started[g];
    end else begin : gen_no_triple
      assign triple_started_g = 1'b0;
    end

    dl_hmr_splitlock #(
      .Cfg (Cfg),
      .Slot(g)
    ) u_splitlock (
      .clk_i,
      .rst_ni,
      .req_valid_i     (mode_req[g]),
      .req_triple_i    (mode_req_triple),
      .req_en_i        (mode_req_en),
      .req_main_i      (mode_req_main),
      .pair_started_i  (pair_started[g]),
      .triple_started_i(triple_started_g),
      .held_i          (slot_held[g]),
      .mismatch_i      (sl_mismatch_q[g]),
      .core_meet_i     (core_meet),
      .sp_saved_i      (sp_saved),
      .rec_busy_i      (rec_busy_i[g]),
      .rec_held_i      (rec_held_i[g]),
      .sync_fail_i     (sync_fail_i[g]),
      .group_release_i (group_release_i[g]),
      .pair_active_o   (pair_en[g]),
      .triple_active_o (slot_triple_active[g]),
      .pair_next_o     (pair_en_next[g]),
      .triple_next_o   (slot_triple_next[g]),
      .state_o         (sl_state[g]),
      .state_triple_o  (sl_triple[g]),
      .aborted_pair_o  (aborted_pair[g]),
      .aborted_triple_o(slot_aborted_triple[g]),
      .lock_o          (lock[g]),
      .exit_o          (sl_exit[g]),
      .helper_irq_o    (sl_helper_irq[g]),
      .saved_o         (sl_saved[g]),
      .pending_o       (sl_pending[g]),
      .clear_o         (sl_clear[g]),
      .returning_o     (sl_returning[g]),
      .resv_clear_o    (sl_resv_clear[g]),
      .group_event_o   (group_event_o[g])
    );
  end

  assign triple_en  = slot_triple_active[NumTriples-1:0];
  assign seq_busy   = rec_busy_i | lock;
  assign seq_hold   = rec_hold_i | lock;
  assign sync_req_o = lock;

  // Clears of the cores by this unit (exit, failed lock, returning core, split of a held group),
  // registered in dl_hmr_core_state: each in the first cycle of the core's independent mode.
  logic [  NumCores-1:0] clear_q;
  logic [  NumCores-1:0] clear_d;

  // The first cycle of each lock (a forced fetch kill at the main slot).
  logic [GroupSlots-1:0] lock_q;
  logic [GroupSlots-1:0] lock_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_lock_start
    if (!rst_ni) begin
      lock_q <= '0;
    end else begin
      lock_q <= lock;
    end
  end

  assign lock_start = lock & ~lock_q;

  // The lock of the next cycle, for the registered hold of the members: a slot's group is
  // locked from the edge at which it becomes active out of ENTRY (the only way out of ENTRY into
  // an active mode) until the release or the end of its active mode (an abort of the lock, a
  // split). Decoded from the state machine's outputs; asserted equal to the lock one cycle on.
  logic [GroupSlots-1:0] lock_next;

  for (genvar g = 0; g < GroupSlots; g++) begin : gen_lock_next
    assign lock_next[g] = (pair_en_next[g] || slot_triple_next[g])
                       && ((sl_state[g] == SlEntry) || (lock[g] && !group_release_i[g]));
  end

  // Slots without a triple never activate one.
  if (NumTriples < GroupSlots) begin : gen_unused_triple_slots
    logic unused_triple_slots;
    assign unused_triple_slots = ^{slot_triple_active[GroupSlots-1:NumTriples],
                                   slot_triple_next[GroupSlots-1:NumTriples],
                                   slot_aborted_triple[GroupSlots-1:NumTriples]};
  end

  logic [NumCores-1:0] helper_irq_any;
  logic [NumCores-1:0] saved_any;
  logic [NumCores-1:0] pending_any;  // member of a pending entry
  logic [NumCores-1:0] sl_clear_any;
  logic [NumCores-1:0] sl_returning_any;
  logic [NumCores-1:0] sl_resv_clear_any;

  always_comb begin : proc_slot_or
    helper_irq_any    = '0;
    saved_any         = '0;
    pending_any       = '0;
    sl_clear_any      = '0;
    sl_returning_any  = '0;
    sl_resv_clear_any = '0;
    for (int g = 0; g < GroupSlots; g++) begin
      helper_irq_any |= sl_helper_irq[g];
      saved_any |= sl_saved[g];
      pending_any |= sl_pending[g];
      sl_clear_any |= sl_clear[g];
      sl_returning_any |= sl_returning[g];
      sl_resv_clear_any |= sl_resv_clear[g];
    end
  end

  assign helper_irq_o = helper_irq_any;

  // ---------------------------------------------------------------------------------------------
  // Group decode: registered one-hot selects
  // ---------------------------------------------------------------------------------------------

  // The selects of the datapath are flops of their own, loaded from the next state of the
  // split-lock state machines' mode registers in the edge that loads those registers, so in
  // every cycle each equals the decode of the present mode (asserted at the end). A mode
  // register changes only through its state machine (a request decided in its acceptance cycle,
  // a lock, a release, an abort), never from a datapath signal of the same cycle; its next state
  // is settled well before the edge. The request, the grant and the hold of the cores therefore
  // start at these flops, not at the mode registers and a decode behind them:
  //   - sel_pair / sel_triple, per core: membership, for the hold, clear and mismatch flags
  //     (small fanout, plain flops);
  //   - fan_sel_q, per core: the fan-out's one-hot source select (own, pair main, triple main);
  //   - slot_sel_q, per slot: the slot output's one-hot select (own, pair, triple, idle).
  // The last two drive every bit of a bundle; they are loaded only when a mode changes, which
  // keeps them distinct from the membership flops in synthesis (so the hold does not inherit
  // their buffer trees).
  logic [NumCores-1:0]      sel_pair;  // core takes its pair's main slot
  logic [NumCores-1:0]      sel_triple;  // core takes its triple's main slot
  logic [NumCores-1:0]      grouped;
  logic [NumCores-1:0]      helper;
  logic [NumCores-1:0]      sel_pair_d;
  logic [NumCores-1:0]      sel_triple_d;
  logic [NumCores-1:0]      helper_d;
  logic [NumCores-1:0][2:0] fan_sel_d;
  logic [NumCores-1:0][2:0] fan_sel_q;
  logic [NumCores-1:0][3:0] slot_sel_d;
  logic [NumCores-1:0][3:0] slot_sel_q;
  logic [NumCores-1:0][3:0] slot_sel_next;  // the slot selects of the next cycle
  logic                     mode_change;

  // Per slot, the state of the pair and of the triple whose main core it is, zero-extended from
  // the group vectors: slot s >= NumPairs is no pair's main slot, s >= NumTriples no triple's.
  logic [NumCores-1:0]      main_pair_en;
  logic [NumCores-1:0]      main_triple_en;
  logic [NumCores-1:0]      main_pair_next;
  logic [NumCores-1:0]      main_triple_next;

  assign main_pair_en     = NumCores'(pair_en);
  assign main_triple_en   = NumCores'(triple_en);
  assign main_pair_next   = NumCores'(pair_en_next);
  assign main_triple_next = NumCores'(triple_en_next);

  // Per core: its pair (if any), its triple and its member index there are constants.
  for (genvar c = 0; c < NumCores; c++) begin : gen_decode
    localparam int unsigned TripleIdx = hmr_triple_of(Cfg, c);

    if (hmr_in_pair(Cfg, c)) begin : gen_in_pair
      assign sel_pair_d[c] = pair_en_next[hmr_pair_of(Cfg, c)];
    end else begin : gen_no_pair
      assign sel_pair_d[c] = 1'b0;
    end
    assign sel_triple_d[c] = triple_en_next[TripleIdx];
    assign helper_d[c] = (sel_pair_d[c] && (c >= NumPairs))
                      || (sel_triple_d[c] && (c >= NumTriples));
    // The fan-out takes the triple's main slot over the pair's (the two never overlap).
    assign fan_sel_d[c][SelTriple] = sel_triple_d[c];
    assign fan_sel_d[c][SelPair] = sel_pair_d[c] && !sel_triple_d[c];
    assign fan_sel_d[c][SelOwn] = !sel_pair_d[c] && !sel_triple_d[c];

    // Slot c: main of a triple, else main of a pair, else idle for a helper, else its own core.
    assign slot_sel_d[c][SelTriple] = main_triple_next[c];
    assign slot_sel_d[c][SelPair] = main_pair_next[c] && !main_triple_next[c];
    assign slot_sel_d[c][SelIdle] = helper_d[c] && !main_pair_next[c] && !main_triple_next[c];
    assign slot_sel_d[c][SelOwn] = !helper_d[c] && !main_pair_next[c] && !main_triple_next[c];
  end

  assign triple_en_next = slot_triple_next[NumTriples-1:0];
  assign mode_change    = (pair_en_next != pair_en) || (triple_en_next != triple_en);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_member_sel
    if (!rst_ni) begin
      sel_pair   <= '0;
      sel_triple <= '0;
    end else begin
      sel_pair   <= sel_pair_d;
      sel_triple <= sel_triple_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_datapath_sel
    if (!rst_ni) begin
      for (int c = 0; c < NumCores; c++) begin
        fan_sel_q[c]  <= 3'(1) << SelOwn;
        slot_sel_q[c] <= 4'(1) << SelOwn;
      end
    end else if (mode_change) begin
      fan_sel_q  <= fan_sel_d;
      slot_sel_q <= slot_sel_d;
    end
  end

  for (genvar c = 0; c < NumCores; c++) begin : gen_core_state
    assign grouped[c]       = sel_pair[c] || sel_triple[c];
    assign helper[c]        = slot_sel_q[c][SelIdle];
    assign slot_sel_next[c] = mode_change ? slot_sel_d[c] : slot_sel_q[c];
  end

  always_comb begin : proc_group_mode
    for (int g = 0; g < GroupSlots; g++) begin
      group_mode_o[g] = HmrIndependent;
      if (g < NumTriples && triple_en[g]) begin
        group_mode_o[g] = HmrTriple;
      end else if (pair_en[g]) begin
        group_mode_o[g] = HmrDual;
      end
    end
  end

  assign core_helper_o = helper;

  // ---------------------------------------------------------------------------------------------
  // Input fan-out
  // ---------------------------------------------------------------------------------------------

  logic [NumCores-1:0] fan_own;
  logic [NumCores-1:0] fan_pair;
  logic [NumCores-1:0] fan_triple;

  for (genvar c = 0; c < NumCores; c++) begin : gen_fan_sel
    assign fan_own[c]    = fan_sel_q[c][SelOwn];
    assign fan_pair[c]   = fan_sel_q[c][SelPair];
    assign fan_triple[c] = fan_sel_q[c][SelTriple];
  end

  dl_hmr_fanout #(
    .Cfg      (Cfg),
    .core_in_t(core_in_t)
  ) u_fanout (
    .slot_in_i,
    .sel_own_i   (fan_own),
    .sel_pair_i  (fan_pair),
    .sel_triple_i(fan_triple),
    .core_in_o
  );

  // ---------------------------------------------------------------------------------------------
  // Triples (majority voters) and pairs (checkers): output gating and held state
  // ---------------------------------------------------------------------------------------------

  logic      [NumTriples-1:0][2:0] triple_flags;  // member m differs from the vote
  logic      [NumTriples-1:0][2:0] outvoted_q;  // members flagged since the last clear
  logic      [NumTriples-1:0][2:0] outvoted_new;  // flagged now, not before
  logic      [NumTriples-1:0]      triple_double;  // two members differ: no majority to trust
  logic      [NumTriples-1:0]      triple_held;  // held and still in triple mode
  logic      [NumTriples-1:0]      triple_held_next;
  core_out_t [NumTriples-1:0]      triple_out;
  logic      [NumTriples-1:0]      triple_req_valid;  // voted data request valid, ungated

  for (genvar k = 0; k < NumTriples; k++) begin : gen_triple
    dl_hmr_triple #(
      .core_out_t(core_out_t)
    ) u_triple (
      .clk_i,
      .rst_ni,
      .member_i({
        core_out_i[dl_pkg::dl_triple_member(Cfg, k, 2)],
        core_out_i[dl_pkg::dl_triple_member(Cfg, k, 1)],
        core_out_i[dl_pkg::dl_triple_member(Cfg, k, 0)]
      }),
      .en_i(triple_en[k]),
      .en_next_i(triple_en_next[k]),
      .seq_busy_i(seq_busy[k]),
      .seq_hold_i(seq_hold[k]),
      .release_i(group_release_i[k]),
      .outvoted_clear_i((mode_req[k] && mode_req_triple) || group_release_i[k]),
      .check_i(!sl_exit[k]),
      .out_o(triple_out[k]),
      .req_valid_o(triple_req_valid[k]),
      .flags_o(triple_flags[k]),
      .outvoted_o(outvoted_q[k]),
      .outvoted_new_o(outvoted_new[k]),
      .double_o(triple_double[k]),
      .held_o(triple_held[k]),
      .held_next_o(triple_held_next[k])
    );
  end

  logic      [NumPairs-1:0] pair_mismatch;  // any output differs (late)
  logic      [NumPairs-1:0] pair_held;  // held and still in dual mode
  logic      [NumPairs-1:0] pair_held_next;
  core_out_t [NumPairs-1:0] pair_out;
  logic      [NumPairs-1:0] pair_req_valid;  // both copies present a data request

  for (genvar k = 0; k < NumPairs; k++) begin : gen_pair
    dl_hmr_pair #(
      .core_out_t(core_out_t)
    ) u_pair (
      .clk_i,
      .rst_ni,
      .main_i     (core_out_i[dl_pkg::dl_pair_member(Cfg, k, 0)]),
      .helper_i   (core_out_i[dl_pkg::dl_pair_member(Cfg, k, 1)]),
      .en_i       (pair_en[k]),
      .en_next_i  (pair_en_next[k]),
      .seq_busy_i (seq_busy[k]),
      .seq_hold_i (seq_hold[k]),
      .release_i  (group_release_i[k]),
      .check_i    (!sl_exit[k]),
      .out_o      (pair_out[k]),
      .mismatch_o (pair_mismatch[k]),
      .req_valid_o(pair_req_valid[k]),
      .held_o     (pair_held[k]),
      .held_next_o(pair_held_next[k])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Slot outputs
  // ---------------------------------------------------------------------------------------------

  dl_hmr_slot_out #(
    .Cfg       (Cfg),
    .core_out_t(core_out_t)
  ) u_slot_out (
    .clk_i,
    .rst_ni,
    .core_out_i,
    .pair_out_i     (pair_out),
    .triple_out_i   (triple_out),
    .pair_held_i    (pair_held),
    .triple_held_i  (triple_held),
    .seq_hold_i     (seq_hold),
    .rec_clear_i,
    .lock_start_i   (lock_start),
    .slot_sel_i     (slot_sel_q),
    .slot_sel_next_i(slot_sel_next),
    .clear_i        (clear_q),
    .clear_next_i   (clear_d),
    .slot_out_o
  );

  // ---------------------------------------------------------------------------------------------
  // Mismatch flags and the registered compare flag of the split-lock exit
  // ---------------------------------------------------------------------------------------------

  always_comb begin : proc_group_mismatch
    for (int g = 0; g < GroupSlots; g++) begin
      group_mismatch_o[g] = pair_en[g] && pair_mismatch[g];
      if (g < NumTriples) begin
        group_mismatch_o[g] = group_mismatch_o[g] || (triple_en[g] && (|triple_flags[g]));
      end
    end
  end

  always_comb begin : proc_nomajority
    group_nomajority_o = '0;
    for (int k = 0; k < NumTriples; k++) group_nomajority_o[k] = triple_double[k];
  end

  // Outputs that may start a recovery sequence in the next cycle, for the split-lock exit: a
  // pair's mismatch; in a triple two differing members, a newly flagged member or the main core
  // (member 0) flagged. A helper held outvoted stays flagged but is not newly flagged.
  always_comb begin : proc_sl_mismatch
    for (int g = 0; g < GroupSlots; g++) begin
      sl_mismatch[g] = pair_en[g] && pair_mismatch[g];
      if (g < NumTriples) begin
        sl_mismatch[g] = sl_mismatch[g] || (triple_en[g] && (triple_double[g]
                                                             || (|outvoted_new[g])
                                                             || triple_flags[g][0]));
      end
    end
  end

  // The state machines take the flag registered: their next state (the mode, the selects, the
  // clears) never depends on the compare of its own cycle. An exit request in the cycle after
  // such outputs waits (the sequence they start may not yet be busy).
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_sl_mismatch_q
    if (!rst_ni) begin
      sl_mismatch_q <= '0;
    end else begin
      sl_mismatch_q <= sl_mismatch;
    end
  end

  always_comb begin : proc_slot_held
    slot_held = pair_held;
    for (int k = 0; k < NumTriples; k++) slot_held[k] = slot_held[k] || triple_held[k];
  end


  // ---------------------------------------------------------------------------------------------
  // Per-core flags and state: mismatch, held, hold, clear, started, returning, outstanding
  // ---------------------------------------------------------------------------------------------

  logic [NumCores-1:0] core_held;  // member of a held group
  logic [NumCores-1:0] returning_q;
  logic [NumCores-1:0] core_sleep;
  logic [NumCores-1:0] core_wake;
  logic [NumCores-1:0] core_req_valid;
  logic [NumCores-1:0] core_fetch_en;
  logic [NumCores-1:0] slot_gnt;
  logic [NumCores-1:0] slot_rsp_valid;

  for (genvar c = 0; c < NumCores; c++) begin : gen_core_flags
    localparam int unsigned TripleIdx = hmr_triple_of(Cfg, c);
    localparam int unsigned Member = (c - TripleIdx) / NumTriples;  // core k + m * N/3

    logic triple_flag;

    assign triple_flag = sel_triple[c] && triple_flags[TripleIdx][Member];

    if (hmr_in_pair(Cfg, c)) begin : gen_in_pair
      localparam int unsigned PairIdx = hmr_pair_of(Cfg, c);
      assign core_mismatch_o[c] = triple_flag || (sel_pair[c] && pair_mismatch[PairIdx]);
      assign core_held[c]       = (sel_pair[c] && pair_held[PairIdx])
                               || (sel_triple[c] && triple_held[TripleIdx]);
    end else begin : gen_no_pair
      assign core_mismatch_o[c] = triple_flag;
      assign core_held[c]       = sel_triple[c] && triple_held[TripleIdx];
    end

    assign core_sleep[c]     = core_out_i[c].sleep;
    assign core_wake[c]      = core_out_i[c].wake;
    assign core_req_valid[c] = core_out_i[c].data_req_valid;
    assign core_fetch_en[c]  = core_in_o[c].fetch_enable;
    assign slot_gnt[c]       = slot_in_i[c].data_gnt;
    assign slot_rsp_valid[c] = slot_in_i[c].data_rsp_valid;
  end

  dl_hmr_core_state #(
    .Cfg(Cfg)
  ) u_core_state (
    .clk_i,
    .rst_ni,
    .sel_pair_i        (sel_pair),
    .sel_triple_i      (sel_triple),
    .sel_pair_next_i   (sel_pair_d),
    .sel_triple_next_i (sel_triple_d),
    .pair_held_next_i  (pair_held_next),
    .triple_held_next_i(triple_held_next),
    .lock_next_i       (lock_next),
    .rec_hold_i,
    .rec_clear_i,
    .rec_member_hold_i,
    .sl_clear_i        (sl_clear_any),
    .sl_returning_i    (sl_returning_any),
    .pending_i         (pending_any),
    .sl_resv_clear_i   (sl_resv_clear_any),
    .sp_write_i        (sp_write_o),
    .sp_write_zero_i   (sp_write_zero_o),
    .core_sleep_i      (core_sleep),
    .core_wake_i       (core_wake),
    .core_req_valid_i  (core_req_valid),
    .core_fetch_en_i   (core_fetch_en),
    .slot_gnt_i        (slot_gnt),
    .slot_rsp_valid_i  (slot_rsp_valid),
    .core_hold_o,
    .core_clear_o,
    .clear_o           (clear_q),
    .clear_next_o      (clear_d),
    .returning_o       (returning_q),
    .core_meet_o       (core_meet),
    .sp_saved_o        (sp_saved),
    .pair_started_o    (pair_started),
    .triple_started_o  (triple_started),
    .resv_clear_o
  );

  // ---------------------------------------------------------------------------------------------
  // Fault events: a pair's first mismatch before it is held, a triple member's first flag since
  // its mode register was written or its group released (MULTI when it holds the triple); none
  // during a recovery or lock sequence. The recovery unit's events follow as sources 2G+1 on.
  // ---------------------------------------------------------------------------------------------

  // group slots, then the mode register, then the recovery unit's group slots
  logic         [2*GroupSlots:0] event_valid;
  fault_event_t [2*GroupSlots:0] event_info;

  always_comb begin : proc_events
    for (int g = 0; g < GroupSlots; g++) begin
      event_valid[g]        = pair_en[g] && pair_mismatch[g] && !pair_held[g] && !seq_busy[g];
      event_info[g].code    = dl_pkg::FaultDualMismatch;
      event_info[g].core    = CoreIdxBits'(g);
      event_info[g].group   = GroupIdxBits'(g);
      event_info[g].multi   = 1'b0;
      event_info[g].members = 3'b000;
      if (g < NumTriples) begin
        if (|outvoted_new[g]) begin
          event_valid[g]     = 1'b1;
          event_info[g].code = dl_pkg::FaultTripleOutvote;
          // The lowest newly flagged member is reported; MULTI says that another member differs
          // too, in this cycle or before: the triple is held from the next cycle.
          for (int m = TripleMembers - 1; m >= 0; m--) begin
            if (outvoted_new[g][m]) begin
              event_info[g].core = CoreIdxBits'(dl_pkg::dl_triple_member(Cfg, g, m));
            end
          end
          event_info[g].multi   = triple_double[g];
          event_info[g].members = triple_flags[g];
        end
      end
      event_valid[GroupSlots+1+g] = rec_event_valid_i[g];
      event_info[GroupSlots+1+g]  = rec_event_i[g];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Register target and fault log
  // ---------------------------------------------------------------------------------------------

  logic                          log_head_valid;
  fault_entry_t                  log_head;
  logic         [ CountBits-1:0] log_count;
  logic                          log_overflow;
  logic                          log_pop;
  logic                          log_overflow_clear;
  logic         [GroupSlots-1:0] fault_out_clear;
  logic                          irq_en_fault;
  logic                          irq_en_log;
  dl_hmr_regs #(
    .Cfg          (Cfg),
    .req_t        (reg_req_t),
    .rsp_t        (reg_rsp_t),
    .FaultLogDepth(FaultLogDepth)
  ) u_regs (
    .clk_i,
    .rst_ni,
    .req_valid_i         (reg_req_valid_i),
    .req_ready_o         (reg_req_ready_o),
    .req_i               (reg_req_i),
    .rsp_valid_o         (reg_rsp_valid_o),
    .rsp_ready_i         (reg_rsp_ready_i),
    .rsp_o               (reg_rsp_o),
    .mode_req_o          (mode_req),
    .mode_req_triple_o   (mode_req_triple),
    .mode_req_en_o       (mode_req_en),
    .mode_req_main_o     (mode_req_main),
    .reject_valid_o      (event_valid[GroupSlots]),
    .reject_o            (event_info[GroupSlots]),
    .pair_active_i       (pair_en),
    .triple_active_i     (triple_en),
    .sl_state_i          (sl_state),
    .sl_triple_i         (sl_triple),
    .aborted_pair_i      (aborted_pair),
    .aborted_triple_i    (slot_aborted_triple[NumTriples-1:0]),
    .core_grouped_i      (grouped),
    .core_helper_i       (helper),
    .core_held_i         (core_held),
    .pair_held_i         (pair_held),
    .triple_held_i       (triple_held),
    .pair_started_i      (pair_started),
    .triple_started_i    (triple_started),
    .triple_outvoted_i   (outvoted_q),
    .saved_i             (saved_any),
    .helper_irq_i        (helper_irq_any),
    .returning_i         (returning_q),
    .sp_write_o,
    .sp_write_zero_o,
    .log_head_valid_i    (log_head_valid),
    .log_head_i          (log_head),
    .log_count_i         (log_count),
    .log_overflow_i      (log_overflow),
    .log_pop_o           (log_pop),
    .log_overflow_clear_o(log_overflow_clear),
    .fault_valid_i       (fault_valid_o),
    .fault_code_i        (fault_code_o),
    .fault_out_clear_o   (fault_out_clear),
    .irq_en_fault_o      (irq_en_fault),
    .irq_en_log_o        (irq_en_log)
  );

  dl_hmr_fault_log #(
    .Cfg  (Cfg),
    .Depth(FaultLogDepth)
  ) u_fault_log (
    .clk_i,
    .rst_ni,
    .event_valid_i    (event_valid),
    .event_i          (event_info),
    .pop_i            (log_pop),
    .overflow_clear_i (log_overflow_clear),
    .fault_out_clear_i(fault_out_clear),
    .irq_en_fault_i   (irq_en_fault),
    .irq_en_log_i     (irq_en_log),
    .head_valid_o     (log_head_valid),
    .head_o           (log_head),
    .count_o          (log_count),
    .overflow_o       (log_overflow),
    .fault_valid_o,
    .fault_code_o,
    .irq_host_o
  );
`ifndef SYNTHESIS
  // The main slots' forced kills (recovery clear, first cycle of a lock).
  logic [GroupSlots-1:0] kill_forced;
  assign kill_forced = rec_clear_i | lock_start;

  // Members of a locked group.
  logic [NumCores-1:0] lock_hold;
  for (genvar c = 0; c < NumCores; c++) begin : gen_lock_hold
    if (hmr_in_pair(Cfg, c)) begin : gen_in_pair
      assign lock_hold[c] = (sel_pair[c] && lock[hmr_pair_of(
        Cfg, c
      )]) || (sel_triple[c] && lock[hmr_triple_of(
        Cfg, c
      )]);
    end else begin : gen_no_pair
      assign lock_hold[c] = sel_triple[c] && lock[hmr_triple_of(Cfg, c)];
    end
  end

  // The registered selects equal the decode of the present mode and are one-hot.
  for (genvar c = 0; c < NumCores; c++) begin : gen_assert_sel
    logic pair_member;
    logic triple_main;
    logic pair_main;
    logic helper_now;
    if (hmr_in_pair(Cfg, c)) begin : gen_in_pair
      assign pair_member = pair_en[hmr_pair_of(Cfg, c)];
    end else begin : gen_no_pair
      assign pair_member = 1'b0;
    end
    assign triple_main = main_triple_en[c];
    assign pair_main = main_pair_en[c];
    assign helper_now = (pair_member && (c >= NumPairs)) || (triple_en[hmr_triple_of(
      Cfg, c
    )] && (c >= NumTriples));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_pair[c] == pair_member && sel_triple[c] == triple_en[hmr_triple_of(
      Cfg, c
    )])
    else $error("dl_hmr: membership select of core %0d differs from the mode", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
      fan_sel_q[c]
    ) && fan_sel_q[c][SelTriple] == sel_triple[c] &&
      fan_sel_q[c][SelPair] == (sel_pair[c] && !sel_triple[c]))
    else $error("dl_hmr: fan-out select of core %0d differs from the mode", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
      slot_sel_q[c]
    ) && slot_sel_q[c][SelTriple] == triple_main &&
      slot_sel_q[c][SelPair] == (pair_main && !triple_main) &&
      slot_sel_q[c][SelIdle] == (helper_now && !pair_main && !triple_main))
    else $error("dl_hmr: slot select of slot %0d differs from the mode", c);
  end

  // One-hot membership: a core is in at most one active group, a group slot has at most one.
  for (genvar c = 0; c < NumCores; c++) begin : gen_assert_core
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({sel_pair[c], sel_triple[c]}))
    else $error("dl_hmr: core %0d in two groups", c);

    // Fan-out identity: every member receives its main slot's bundle unchanged.
    if (hmr_in_pair(Cfg, c)) begin : gen_assert_pair_fanout
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        sel_pair[c] |-> core_in_o[c] == slot_in_i[hmr_pair_of(
        Cfg, c
      )])
      else $error("dl_hmr: core %0d input differs from its pair's main slot", c);
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_triple[c] |-> core_in_o[c] == slot_in_i[hmr_triple_of(
      Cfg, c
    )])
    else $error("dl_hmr: core %0d input differs from its triple's main slot", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !grouped[c] |-> core_in_o[c] == slot_in_i[c])
    else $error("dl_hmr: independent core %0d input differs from its slot", c);

    // A helper's slot is idle, and its slot grants nothing (the fan-out's data grant relies on
    // it).
    assert property (@(posedge clk_i) disable iff (!rst_ni) helper[c] |-> slot_out_o[c] == '0)
    else $error("dl_hmr: helper slot %0d not idle", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni) helper[c] |-> !slot_in_i[c].data_gnt)
    else $error("dl_hmr: helper slot %0d granted a data request", c);
  end

  // Nothing leaves a pair in a mismatch cycle: no fetch, kill, flush or debug handshake, and a
  // data request that leaves is cancelled; no data request unless both copies present one.
  for (genvar k = 0; k < NumPairs; k++) begin : gen_assert_pair
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_en[k] && (pair_mismatch[k] || pair_held[k]) |->
        !slot_out_o[k].fetch_req_valid && (!slot_out_o[k].fetch_kill || kill_forced[k])
        && !slot_out_o[k].icache_flush && !slot_out_o[k].dbg_reg_req_ready
        && !slot_out_o[k].dbg_reg_rsp_valid
        && (!slot_out_o[k].data_req_valid || slot_out_o[k].data_cancel))
    else $error("dl_hmr: pair %0d emitted in a mismatch cycle", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_en[k] && (!pair_req_valid[k] || pair_held[k]) |-> !slot_out_o[k].data_req_valid)
    else $error("dl_hmr: pair %0d data request left from one copy or while held", k);
    // A held pair is left only through a release or through the split that clears its members.
    localparam int unsigned Member0 = dl_pkg::dl_pair_member(Cfg, k, 0);
    localparam int unsigned Member1 = dl_pkg::dl_pair_member(Cfg, k, 1);
    logic members_cleared;
    assign members_cleared = core_clear_o[Member0] && core_clear_o[Member1];
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_held[k] && !group_release_i[k] |=> pair_held[k] || members_cleared)
    else $error("dl_hmr: pair %0d left its held state without a clear or a release", k);
  end

  // A triple with two differing members emits like a mismatching pair; held, no request leaves.
  for (genvar k = 0; k < NumTriples; k++) begin : gen_assert_triple
    localparam int unsigned Member0 = dl_pkg::dl_triple_member(Cfg, k, 0);
    localparam int unsigned Member1 = dl_pkg::dl_triple_member(Cfg, k, 1);
    localparam int unsigned Member2 = dl_pkg::dl_triple_member(Cfg, k, 2);
    logic members_cleared;
    assign members_cleared = core_clear_o[Member0] && core_clear_o[Member1]
                          && core_clear_o[Member2];
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      triple_en[k] && (triple_double[k] || triple_held[k]) |->
        !slot_out_o[k].fetch_req_valid && (!slot_out_o[k].fetch_kill || kill_forced[k])
        && !slot_out_o[k].icache_flush && !slot_out_o[k].dbg_reg_req_ready
        && !slot_out_o[k].dbg_reg_rsp_valid
        && (!slot_out_o[k].data_req_valid || slot_out_o[k].data_cancel))
    else $error("dl_hmr: triple %0d emitted with two differing members", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      triple_held[k] |-> !slot_out_o[k].data_req_valid)
    else $error("dl_hmr: held triple %0d emitted a data request", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      triple_en[k] && !triple_req_valid[k] |-> !slot_out_o[k].data_req_valid)
    else $error("dl_hmr: triple %0d data request left without a majority presenting one", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      triple_held[k] && !group_release_i[k] |=> triple_held[k] || members_cleared)
    else $error("dl_hmr: triple %0d left its held state without a clear or a release", k);
  end

  // The registered hold is the held state, the lock and this unit's clear of the present cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_core_state.hold_q == (core_held | lock_hold | clear_q))
  else $error("dl_hmr: registered hold differs from the held state, the lock and the clear");

  // The compare does not count in the cycle an exit is applied.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sl_exit & (group_mismatch_o | sl_mismatch)) == '0)
  else $error("dl_hmr: a mismatch counted in the cycle an exit is applied");

  // The decoded lock of the next cycle is the lock.
  logic [GroupSlots-1:0] lock_pred_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_lock_pred
    if (!rst_ni) begin
      lock_pred_q <= '0;
    end else begin
      lock_pred_q <= lock_next;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_pred_q == lock)
  else $error("dl_hmr: decoded next lock differs from the lock");

  // A slot grants only a presented request (the outstanding count relies on it); an
  // independent core's slot request is its own valid outside a clear.
  for (genvar s = 0; s < NumCores; s++) begin : gen_assert_outstanding
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_in_i[s].data_gnt |-> slot_out_o[s].data_req_valid)
    else $error("dl_hmr: slot %0d granted without a request", s);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !grouped[s] |-> slot_out_o[s].data_req_valid
                      == (core_out_i[s].data_req_valid && !clear_q[s]))
    else $error("dl_hmr: independent slot %0d request differs from its core's", s);
  end

  for (genvar g = 0; g < GroupSlots; g++) begin : gen_assert_group
    // While a sequence holds the group, nothing but the forced kill leaves its main slot.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_hold[g] && (pair_en[g] || ((g < NumTriples) && slot_triple_active[g])) |->
        !slot_out_o[g].fetch_req_valid && !slot_out_o[g].data_req_valid
        && !slot_out_o[g].icache_flush && (!slot_out_o[g].fetch_kill || kill_forced[g]))
    else $error("dl_hmr: group slot %0d emitted while held by a sequence", g);
    if (g < NumTriples) begin : gen_assert_slot_onehot
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({pair_en[g], triple_en[g]}))
      else $error("dl_hmr: group slot %0d has a pair and a triple", g);
    end
  end
`endif

endmodule
