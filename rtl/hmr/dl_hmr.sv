// dl_hmr: redundancy unit between the cores and their core slots.
// Groups: pair k = (k, k + N/2), triple k = (k, k + N/3, k + 2N/3); the lowest core is the main
// core and names the group slot. One split-lock state machine per group slot (dl_hmr_splitlock)
// holds its mode and forms and splits groups of running cores (entry with helper interrupts, lock,
// the recovery unit's lock sequence, exit with the helpers cleared). In a group every member
// receives the main slot's input bundle in the same cycle, bit for bit (so the hart ID is the main
// core's); helper slots receive an idle bundle. A triple's main slot carries the bitwise majority
// of the three members and flags one differing core; the group runs on. A pair's main slot
// carries the main core's bundle: where the two differ, no fetch, flush, kill or debug handshake
// leaves and a presented data request is cancelled in its grant cycle (late), while the data
// request valid itself needs only both copies' valids (no compare on the grant loop). A triple with
// two differing members is gated the same way (late cancel only). Either group is then held until
// group_release_i or its split (EN written 0), which clears the members for one cycle. Faults go
// to the log and the group slot's fault output (dl_hmr_fault_log).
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
      .mismatch_i      (sl_mismatch[g]),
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
  // registered: each in the first cycle of the core's independent mode.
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
  localparam int unsigned SelOwn = 0;
  localparam int unsigned SelPair = 1;
  localparam int unsigned SelTriple = 2;
  localparam int unsigned SelIdle = 3;  // slot selects only: a helper's slot is idle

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
    assign grouped[c] = sel_pair[c] || sel_triple[c];
    assign helper[c]  = slot_sel_q[c][SelIdle];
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

  localparam int unsigned OutBits = $bits(core_out_t);

  typedef logic [OutBits-1:0] out_vec_t;

  // Per slot, zero-extended as above: the held state (next cycle) of the pair and the triple
  // whose main slot it is, their gated bundles, the data request valids of their other members
  // (pair helper; triple members 1 and 2) and the sequence hold of the group slot.
  logic      [  NumCores-1:0] main_pair_held;
  logic      [  NumCores-1:0] main_triple_held;
  logic      [  NumCores-1:0] main_pair_held_next;
  logic      [  NumCores-1:0] main_triple_held_next;
  core_out_t [  NumCores-1:0] main_pair_out;
  core_out_t [  NumCores-1:0] main_triple_out;
  logic      [  NumCores-1:0] main_pair_helper_valid;
  logic      [  NumCores-1:0] main_triple_valid1;
  logic      [  NumCores-1:0] main_triple_valid2;
  logic      [  NumCores-1:0] main_seq_hold;
  logic      [  NumPairs-1:0] pair_helper_valid;
  logic      [NumTriples-1:0] triple_valid1;
  logic      [NumTriples-1:0] triple_valid2;

  for (genvar k = 0; k < NumPairs; k++) begin : gen_pair_valid
    assign pair_helper_valid[k] = core_out_i[dl_pkg::dl_pair_member(Cfg, k, 1)].data_req_valid;
  end

  for (genvar k = 0; k < NumTriples; k++) begin : gen_triple_valid
    assign triple_valid1[k] = core_out_i[dl_pkg::dl_triple_member(Cfg, k, 1)].data_req_valid;
    assign triple_valid2[k] = core_out_i[dl_pkg::dl_triple_member(Cfg, k, 2)].data_req_valid;
  end

  assign main_pair_held         = NumCores'(pair_held);
  assign main_triple_held       = NumCores'(triple_held);
  assign main_pair_held_next    = NumCores'(pair_held_next);
  assign main_triple_held_next  = NumCores'(triple_held_next);
  assign main_pair_out          = {{(NumCores - NumPairs) * OutBits{1'b0}}, pair_out};
  assign main_triple_out        = {{(NumCores - NumTriples) * OutBits{1'b0}}, triple_out};
  assign main_pair_helper_valid = NumCores'(pair_helper_valid);
  assign main_triple_valid1     = NumCores'(triple_valid1);
  assign main_triple_valid2     = NumCores'(triple_valid2);
  assign main_seq_hold          = NumCores'(seq_hold);

  // The slot selects with the flop-held terms of the request valid folded in (this unit's clear
  // and the group's held state), registered from their next state: the members' request valids
  // then meet them in the slot's request gate alone. The sequence hold (the recovery unit's flop
  // and the lock) stays a separate term.
  logic [NumCores-1:0][3:0] slot_pass_d;
  logic [NumCores-1:0][3:0] slot_pass_q;
  logic [NumCores-1:0][3:0] slot_sel_next;

  for (genvar s = 0; s < NumCores; s++) begin : gen_slot_pass
    assign slot_sel_next[s] = mode_change ? slot_sel_d[s] : slot_sel_q[s];
    assign slot_pass_d[s][SelOwn] = slot_sel_next[s][SelOwn] && !clear_d[s];
    assign slot_pass_d[s][SelPair] = slot_sel_next[s][SelPair] && !clear_d[s]
                                  && !main_pair_held_next[s];
    assign slot_pass_d[s][SelTriple] = slot_sel_next[s][SelTriple] && !clear_d[s]
                                    && !main_triple_held_next[s];
    assign slot_pass_d[s][SelIdle] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_slot_pass
    if (!rst_ni) begin
      for (int s = 0; s < NumCores; s++) begin
        slot_pass_q[s] <= 4'(1) << SelOwn;
      end
    end else begin
      slot_pass_q <= slot_pass_d;
    end
  end

  for (genvar s = 0; s < NumCores; s++) begin : gen_slot_out
    // One AND-OR of the one-hot registered selects: own core, pair check, triple vote (a
    // helper's slot selects none and is idle).
    out_vec_t own_part;
    out_vec_t pair_part;
    out_vec_t triple_part;
    logic     req_valid;
    logic     pass_pair;  // the pair may present a request: selected, not held, no sequence hold
    logic     pass_triple;

    assign own_part    = out_vec_t'(core_out_i[s]) & {OutBits{slot_sel_q[s][SelOwn]}};
    assign pair_part   = out_vec_t'(main_pair_out[s]) & {OutBits{slot_sel_q[s][SelPair]}};
    assign triple_part = out_vec_t'(main_triple_out[s]) & {OutBits{slot_sel_q[s][SelTriple]}};

    // The data request valid is the head of the grant loop. The hold terms (held state, clear,
    // sequence hold: all flops; the recovery unit's hold is a flop there) are in the pass terms,
    // and the pair's AND and the triple's majority of the members' valids meet the pass terms in
    // one small function of its own (dl_hmr_req_gate), so that a valid crosses two gates. It
    // equals the selected, gated bundle's valid (asserted).
    assign pass_pair   = slot_pass_q[s][SelPair] && !main_seq_hold[s];
    assign pass_triple = slot_pass_q[s][SelTriple] && !main_seq_hold[s];

    dl_hmr_req_gate u_req_gate (
      .own_valid_i   (core_out_i[s].data_req_valid),
      .helper_valid_i(main_pair_helper_valid[s]),
      .member_valid_i({main_triple_valid2[s], main_triple_valid1[s]}),
      .pass_own_i    (slot_pass_q[s][SelOwn]),
      .pass_pair_i   (pass_pair),
      .pass_triple_i (pass_triple),
      .valid_o       (req_valid)
    );

    // A forced kill discards every answer the slot's L0 still owes, in the first cycle of a
    // lock (the members then take the main slot's answers, which only the main core asked for;
    // a sleeping core's gated clock may even have missed an acceptance), in a recovery clear
    // and in every clear of an independent core by this unit. The cores are held or cleared in
    // those cycles, so no fetch request leaves.
    logic force_kill;
    if (s < GroupSlots) begin : gen_main_slot
      assign force_kill = ((rec_clear_i[s] || lock_start[s]) && !helper[s]) || clear_q[s];
    end else begin : gen_other_slot
      assign force_kill = clear_q[s];
    end

    always_comb begin : proc_select
      slot_out_o[s] = core_out_t'(own_part | pair_part | triple_part);
      if (force_kill) slot_out_o[s].fetch_kill = 1'b1;
      // A core cleared by this unit is held in that cycle: nothing it computed leaves.
      if (clear_q[s]) begin
        slot_out_o[s].fetch_req_valid = 1'b0;
        slot_out_o[s].icache_flush    = 1'b0;
        slot_out_o[s].data_cancel     = 1'b0;
      end
      slot_out_o[s].data_req_valid = req_valid;
    end

`ifndef SYNTHESIS
    // The folded request valid is the selected bundle's gated valid.
    logic selected_valid;
    assign selected_valid = ((core_out_i[s].data_req_valid && slot_sel_q[s][SelOwn])
                          || (main_pair_out[s].data_req_valid && slot_sel_q[s][SelPair])
                          || (main_triple_out[s].data_req_valid && slot_sel_q[s][SelTriple]))
                         && !clear_q[s];

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_out_o[s].data_req_valid == selected_valid)
    else $error("dl_hmr: slot %0d request valid differs from its selected bundle", s);

    // The registered pass terms equal the select with this unit's clear and the held state.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_pass_q[s][SelOwn] == (slot_sel_q[s][SelOwn] && !clear_q[s])
      && slot_pass_q[s][SelPair]
         == (slot_sel_q[s][SelPair] && !clear_q[s] && !main_pair_held[s])
      && slot_pass_q[s][SelTriple]
         == (slot_sel_q[s][SelTriple] && !clear_q[s] && !main_triple_held[s]))
    else $error("dl_hmr: pass term of slot %0d differs from its select and hold", s);
`endif
  end

  // ---------------------------------------------------------------------------------------------
  // Mismatch flags, hold, clear, reservation clear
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

  always_comb begin : proc_slot_held
    slot_held = pair_held;
    for (int k = 0; k < NumTriples; k++) slot_held[k] = slot_held[k] || triple_held[k];
  end

  logic [NumCores-1:0] core_held;  // member of a held group
  logic [NumCores-1:0] hold_d;
  logic [NumCores-1:0] hold_q;  // member of a held or locked group, or cleared by this unit
  logic [NumCores-1:0] gate_pair_member_q;  // membership flops of the hold and clear gates
  logic [NumCores-1:0] gate_triple_member_q;
  logic [NumCores-1:0] returning_q;
  logic [NumCores-1:0] returning_clear;

  for (genvar c = 0; c < NumCores; c++) begin : gen_core_flags
    localparam int unsigned TripleIdx = hmr_triple_of(Cfg, c);
    localparam int unsigned Member = (c - TripleIdx) / NumTriples;  // core k + m * N/3

    logic triple_flag;

    assign triple_flag = sel_triple[c] && triple_flags[TripleIdx][Member];

    // The hold and clear of the cores are the head of the core's request valid (its last
    // gate). The terms known a cycle ahead (held state, lock, this unit's clear) are one flop per
    // core, loaded from the next membership, held state and lock; the recovery unit's hold and
    // clear (flops there) meet that flop in one gate (dl_hmr_hold_gate), ANDed with membership
    // flops of the gates' own.
    logic pair_member_d;
    logic triple_member_d;
    logic pair_member_q;
    logic triple_member_q;
    logic pair_hold_term;
    logic pair_clear_term;
    logic triple_hold_next;  // the triple is held or locked in the next cycle

    assign triple_hold_next = triple_held_next[TripleIdx] || lock_next[TripleIdx];

    if (hmr_in_pair(Cfg, c)) begin : gen_in_pair
      localparam int unsigned PairIdx = hmr_pair_of(Cfg, c);
      assign core_mismatch_o[c] = triple_flag || (sel_pair[c] && pair_mismatch[PairIdx]);
      assign core_held[c]       = (sel_pair[c] && pair_held[PairIdx])
                               || (sel_triple[c] && triple_held[TripleIdx]);
      assign hold_d[c]          = clear_d[c]
                               || (sel_pair_d[c] && (pair_held_next[PairIdx] || lock_next[PairIdx]))
                               || (sel_triple_d[c] && triple_hold_next);
      assign pair_hold_term = rec_hold_i[PairIdx];
      assign pair_clear_term = rec_clear_i[PairIdx];
    end else begin : gen_no_pair
      assign core_mismatch_o[c] = triple_flag;
      assign core_held[c]       = sel_triple[c] && triple_held[TripleIdx];
      assign hold_d[c]          = clear_d[c] || (sel_triple_d[c] && triple_hold_next);
      assign pair_hold_term     = 1'b0;
      assign pair_clear_term    = 1'b0;
    end

    // The gates' membership flops: the same membership as sel_pair and sel_triple (a core is in
    // at most one active group), written so that synthesis keeps them apart from those flops,
    // which the members of a group share and which drive many loads.
    assign pair_member_d   = sel_pair_d[c] && !sel_triple_d[c];
    assign triple_member_d = sel_triple_d[c] && !sel_pair_d[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_gate_member
      if (!rst_ni) begin
        pair_member_q   <= 1'b0;
        triple_member_q <= 1'b0;
      end else begin
        pair_member_q   <= pair_member_d;
        triple_member_q <= triple_member_d;
      end
    end

    assign gate_pair_member_q[c]   = pair_member_q;
    assign gate_triple_member_q[c] = triple_member_q;

    dl_hmr_hold_gate #(
      .NumTerms(1)
    ) u_hold_gate (
      .base_i         (hold_q[c]),
      .pair_member_i  (gate_pair_member_q[c]),
      .triple_member_i(gate_triple_member_q[c]),
      .pair_term_i    (pair_hold_term),
      .triple_term_i  (rec_hold_i[TripleIdx]),
      .y_o            (core_hold_o[c])
    );

    // The recovery unit clears only while it holds (asserted), so its clear needs no hold term.
    dl_hmr_hold_gate #(
      .NumTerms(1)
    ) u_clear_gate (
      .base_i         (clear_q[c]),
      .pair_member_i  (gate_pair_member_q[c]),
      .triple_member_i(gate_triple_member_q[c]),
      .pair_term_i    (pair_clear_term),
      .triple_term_i  (rec_clear_i[TripleIdx]),
      .y_o            (core_clear_o[c])
    );
  end

  // Data accesses of each slot between grant and response; a slot is idle with none outstanding
  // and no request presented, so that a member that joins or leaves a group receives no data
  // response to an access it did not send (fetch answers are discarded by a forced kill
  // instead). A granted request answers in the next cycle at the earliest, so the count never
  // falls below zero. Neither uses the slot's request valid, which stays a single load on the
  // grant loop: a slot grants only a presented request (data port protocol, asserted), and the
  // meeting condition matters only for independent cores (the members of a pending entry and
  // returning cores), whose slot request valid is their own valid outside a clear.
  localparam int unsigned OutstandingBits = 3;
  logic [NumCores-1:0][OutstandingBits-1:0] outstanding_q;
  logic [NumCores-1:0]                      slot_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_outstanding
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int s = 0; s < NumCores; s++) begin
        outstanding_q[s] <= outstanding_q[s]
                         + OutstandingBits'(slot_in_i[s].data_gnt)
                         - OutstandingBits'(slot_in_i[s].data_rsp_valid);
      end
    end
  end

  always_comb begin : proc_meet
    for (int c = 0; c < NumCores; c++) begin
      slot_idle[c] = !(core_out_i[c].data_req_valid && !clear_q[c]) && (outstanding_q[c] == '0);
      core_meet[c] = core_out_i[c].sleep && !core_out_i[c].wake && slot_idle[c];
    end
  end

  // A returning core (an aborted entry's saved helper, or an independent core that saved its
  // state and named it in its SP register) is cleared once it sleeps with its slot idle; it then
  // boots and its boot code reloads the state.
  assign sp_saved        = sp_write_o & ~sp_write_zero_o;
  assign returning_clear = returning_q & core_meet & ~grouped;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_returning
    if (!rst_ni) begin
      returning_q <= '0;
    end else begin
      returning_q <= (returning_q & ~returning_clear) | sl_returning_any
                   | (sp_saved & ~grouped & ~pending_any);
    end
  end

  // The clear comes in the first cycle of the new (independent) mode, one cycle long; the hold
  // stays on in that cycle so that nothing the core computed before the clear leaves its slot.
  // The recovery unit's clear (a flop) passes straight to the members.
  assign clear_d = sl_clear_any | returning_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_clear
    if (!rst_ni) begin
      clear_q <= '0;
      hold_q  <= '0;
    end else begin
      clear_q <= clear_d;
      hold_q  <= hold_d;
    end
  end

  // A core has started once its fetch enable input was 1 since reset or its last clear; from
  // then on it may fetch, and a mode change joins or parts it only through the split-lock state
  // machine.
  logic [NumCores-1:0] started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_started
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        started_q[c] <= !core_clear_o[c] && (started_q[c] || core_in_o[c].fetch_enable);
      end
    end
  end

  for (genvar k = 0; k < NumPairs; k++) begin : gen_pair_started
    localparam int unsigned Member0 = dl_pkg::dl_pair_member(Cfg, k, 0);
    localparam int unsigned Member1 = dl_pkg::dl_pair_member(Cfg, k, 1);
    assign pair_started[k] = started_q[Member0] || started_q[Member1];
  end

  for (genvar k = 0; k < NumTriples; k++) begin : gen_triple_started
    localparam int unsigned Member0 = dl_pkg::dl_triple_member(Cfg, k, 0);
    localparam int unsigned Member1 = dl_pkg::dl_triple_member(Cfg, k, 1);
    localparam int unsigned Member2 = dl_pkg::dl_triple_member(Cfg, k, 2);
    assign triple_started[k] = started_q[Member0] || started_q[Member1] || started_q[Member2];
  end

  // Every member's LR/SC reservation is cleared when its group's mode changes and when its group
  // is released after a sequence; the pulse comes in the next cycle.
  logic [NumCores-1:0] resv_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_resv_clear
    if (!rst_ni) begin
      resv_clear_q <= '0;
    end else begin
      resv_clear_q <= sl_resv_clear_any;
    end
  end

  assign resv_clear_o = resv_clear_q;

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

  // Every clear comes with the hold, so that nothing from before the clear leaves; the recovery
  // unit clears a group only while it holds it; the registered hold is the held state and this
  // unit's clear of the present cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (core_clear_o & ~core_hold_o) == '0)
  else $error("dl_hmr: core cleared without a hold");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rec_clear_i & ~rec_hold_i) == '0)
  else $error("dl_hmr: recovery clear without its hold");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_q == (core_held | lock_hold | clear_q))
  else $error("dl_hmr: registered hold differs from the held state, the lock and the clear");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gate_pair_member_q == sel_pair && gate_triple_member_q == sel_triple)
  else $error("dl_hmr: membership flops of the hold gates differ from the membership");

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

  // A slot answers only what it granted, and the count does not overflow. A slot grants only a
  // presented request; an independent core's slot request is its own valid outside a clear.
  for (genvar s = 0; s < NumCores; s++) begin : gen_assert_outstanding
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_in_i[s].data_gnt |-> slot_out_o[s].data_req_valid)
    else $error("dl_hmr: slot %0d granted without a request", s);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !grouped[s] |-> slot_out_o[s].data_req_valid
                      == (core_out_i[s].data_req_valid && !clear_q[s]))
    else $error("dl_hmr: independent slot %0d request differs from its core's", s);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_in_i[s].data_rsp_valid |-> outstanding_q[s] != '0)
    else $error("dl_hmr: slot %0d response without an outstanding access", s);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_out_o[s].data_req_valid && slot_in_i[s].data_gnt && !slot_in_i[s].data_rsp_valid
      |-> outstanding_q[s] != '1)
    else $error("dl_hmr: slot %0d outstanding count overflows", s);
    // Every clear of an independent core by this unit kills its slot's pending fetch.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_q[s] |-> slot_out_o[s].fetch_kill && !slot_out_o[s].fetch_req_valid)
    else $error("dl_hmr: slot %0d cleared without a fetch kill", s);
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
