// dl_hmr_core_state: per-core state of the redundancy unit. The hold and clear of each core
// (core_hold_o, core_clear_o): one flop per core for the terms known a cycle ahead (held state,
// lock, this unit's clear; loaded from the next membership, held state and lock) and one kept
// AND-OR gate (dl_hmr_hold_gate) with the recovery unit's hold and clear (flops there), ANDed
// with membership flops of the gates' own, and its hold of a core alone. This unit's clears
// (exit, failed lock, split of a held group, returning core) are registered: one cycle, with
// the hold. Also: the started state (fetch enable seen since reset or the last clear), the
// returning state (cleared once the core sleeps with its slot idle), the outstanding data
// accesses of each slot, the meeting condition of the split-lock lock, the reservation clears.
// Latency: core_hold_o, core_clear_o are flops through one gate; every other output is a flop
// except clear_next_o, core_meet_o and sp_saved_o (combinational, for the next state). No
// handshake.
module dl_hmr_core_state #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     NumCores   = Cfg.NumCores,
  localparam int unsigned     GroupSlots = dl_pkg::dl_group_slots(Cfg),
  localparam int unsigned     NumPairs   = dl_pkg::dl_num_pairs(Cfg),
  localparam int unsigned     NumTriples = dl_pkg::dl_num_triples(Cfg)
) (
  // clock and reset
  input  logic                  clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                  rst_ni,
  // verilator lint_on SYNCASYNCNET
  // membership: this cycle's (registered selects) and the next cycle's
  input  logic [  NumCores-1:0] sel_pair_i,
  input  logic [  NumCores-1:0] sel_triple_i,
  input  logic [  NumCores-1:0] sel_pair_next_i,
  input  logic [  NumCores-1:0] sel_triple_next_i,
  // the groups' held state and lock of the next cycle (held: late, from the compare)
  input  logic [  NumPairs-1:0] pair_held_next_i,
  input  logic [NumTriples-1:0] triple_held_next_i,
  input  logic [GroupSlots-1:0] lock_next_i,
  // recovery unit (flops there)
  input  logic [GroupSlots-1:0] rec_hold_i,
  input  logic [GroupSlots-1:0] rec_clear_i,
  input  logic [  NumCores-1:0] rec_member_hold_i,
  // split-lock state machines, ORed over the group slots
  input  logic [  NumCores-1:0] sl_clear_i,          // clear from the next cycle
  input  logic [  NumCores-1:0] sl_returning_i,      // becomes returning
  input  logic [  NumCores-1:0] pending_i,           // member of a pending entry
  input  logic [  NumCores-1:0] sl_resv_clear_i,     // reservation clear in the next cycle
  // SP writes of the register target
  input  logic [  NumCores-1:0] sp_write_i,
  input  logic [  NumCores-1:0] sp_write_zero_i,
  // cores and slots
  input  logic [  NumCores-1:0] core_sleep_i,
  input  logic [  NumCores-1:0] core_wake_i,
  input  logic [  NumCores-1:0] core_req_valid_i,    // core's own data request valid
  input  logic [  NumCores-1:0] core_fetch_en_i,     // fetch enable after the fan-out
  input  logic [  NumCores-1:0] slot_gnt_i,
  input  logic [  NumCores-1:0] slot_rsp_valid_i,
  // outputs
  output logic [  NumCores-1:0] core_hold_o,
  output logic [  NumCores-1:0] core_clear_o,
  output logic [  NumCores-1:0] clear_o,             // this unit's clear of this cycle (flop)
  output logic [  NumCores-1:0] clear_next_o,        // ... of the next cycle
  output logic [  NumCores-1:0] returning_o,
  output logic [  NumCores-1:0] core_meet_o,         // asleep, no wake, slot idle
  output logic [  NumCores-1:0] sp_saved_o,          // core i wrote SP[i] non-zero
  output logic [  NumPairs-1:0] pair_started_o,
  output logic [NumTriples-1:0] triple_started_o,
  output logic [  NumCores-1:0] resv_clear_o
);

  import dl_hmr_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_hmr_core_state: invalid configuration");
  end

  logic [NumCores-1:0] grouped;
  logic [NumCores-1:0] clear_q;
  logic [NumCores-1:0] clear_d;
  logic [NumCores-1:0] hold_d;
  logic [NumCores-1:0] hold_q;  // member of a held or locked group, or cleared by this unit
  logic [NumCores-1:0] returning_q;
  logic [NumCores-1:0] returning_clear;

  assign grouped = sel_pair_i | sel_triple_i;

  // ---------------------------------------------------------------------------------------------
  // Hold and clear
  // ---------------------------------------------------------------------------------------------

  for (genvar c = 0; c < NumCores; c++) begin : gen_core_hold
    localparam int unsigned TripleIdx = hmr_triple_of(Cfg, c);

    // The hold and clear of the cores are the head of the core's request valid (its last
    // gate). The terms known a cycle ahead (held state, lock, this unit's clear) are one flop per
    // core, loaded from the next membership, held state and lock; the recovery unit's hold and
    // clear (flops there) meet that flop in one gate (dl_hmr_hold_gate), ANDed with membership
    // flops of the gates' own. The held state of the next cycle is the only term here that
    // comes from the members' compare of this cycle (the hold acts in the compare's cycle).
    logic pair_member_d;
    logic triple_member_d;
    logic pair_hold_term;
    logic pair_clear_term;
    logic triple_hold_next;  // the triple is held or locked in the next cycle

    assign triple_hold_next = triple_held_next_i[TripleIdx] || lock_next_i[TripleIdx];

    if (hmr_in_pair(Cfg, c)) begin : gen_in_pair
      localparam int unsigned PairIdx = hmr_pair_of(Cfg, c);
      assign hold_d[c] = clear_d[c]
                      || (sel_pair_next_i[c] && (pair_held_next_i[PairIdx] || lock_next_i[PairIdx]))
                      || (sel_triple_next_i[c] && triple_hold_next);
      assign pair_hold_term = rec_hold_i[PairIdx];
      assign pair_clear_term = rec_clear_i[PairIdx];
    end else begin : gen_no_pair
      assign hold_d[c]       = clear_d[c] || (sel_triple_next_i[c] && triple_hold_next);
      assign pair_hold_term  = 1'b0;
      assign pair_clear_term = 1'b0;
    end

    // The gates' membership flops, inside each kept gate: the same membership as sel_pair_i and
    // sel_triple_i (a core is in at most one active group; asserted), apart from those flops,
    // which the members of a group share and which drive many loads, and from the mode
    // registers, whose D input they equal where a core is a member of one group only.
    assign pair_member_d   = sel_pair_next_i[c] && !sel_triple_next_i[c];
    assign triple_member_d = sel_triple_next_i[c] && !sel_pair_next_i[c];

    // The recovery unit's hold of an outvoted member alone is a flop there, like its group hold.
    // It joins this unit's flop ahead of the kept gate, so that the group holds, the latest
    // inputs with the most loads, still cross one gate (AO221) into core_hold_o.
    logic hold_base;

    assign hold_base = hold_q[c] || rec_member_hold_i[c];

    dl_hmr_hold_gate #(
      .NumTerms(1),
      .BaseFlop(1'b0)
    ) u_hold_gate (
      .clk_i,
      .rst_ni,
      .base_i         (hold_base),
      .pair_member_i  (pair_member_d),
      .triple_member_i(triple_member_d),
      .pair_term_i    (pair_hold_term),
      .triple_term_i  (rec_hold_i[TripleIdx]),
      .y_o            (core_hold_o[c])
    );

    // The recovery unit clears only while it holds (asserted), so its clear needs no hold term.
    // clear_q also drives the slot's forced kill and gating and the meeting condition; the gate
    // has a copy of it of its own (its base flop, from the same clear_d, asserted equal), so
    // that the clear crosses no buffer of those loads.
    dl_hmr_hold_gate #(
      .NumTerms(1),
      .BaseFlop(1'b1)
    ) u_clear_gate (
      .clk_i,
      .rst_ni,
      .base_i         (clear_d[c]),
      .pair_member_i  (pair_member_d),
      .triple_member_i(triple_member_d),
      .pair_term_i    (pair_clear_term),
      .triple_term_i  (rec_clear_i[TripleIdx]),
      .y_o            (core_clear_o[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Outstanding accesses, meeting condition, returning cores, clears
  // ---------------------------------------------------------------------------------------------

  // Data accesses of each slot between grant and response; a slot is idle with none outstanding
  // and no request presented, so that a member that joins or leaves a group receives no data
  // response to an access it did not send (fetch answers are discarded by a forced kill
  // instead). A granted request answers in the next cycle at the earliest, so the count never
  // falls below zero. Neither uses the slot's request valid, which stays a single load on the
  // grant loop: a slot grants only a presented request (data port protocol, asserted in
  // dl_hmr), and the meeting condition matters only for independent cores (the members of a
  // pending entry and returning cores), whose slot request valid is their own valid outside a
  // clear.
  localparam int unsigned OutstandingBits = 3;
  logic [NumCores-1:0][OutstandingBits-1:0] outstanding_q;
  logic [NumCores-1:0]                      slot_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_outstanding
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int s = 0; s < NumCores; s++) begin
        outstanding_q[s] <= outstanding_q[s]
                         + OutstandingBits'(slot_gnt_i[s])
                         - OutstandingBits'(slot_rsp_valid_i[s]);
      end
    end
  end

  always_comb begin : proc_meet
    for (int c = 0; c < NumCores; c++) begin
      slot_idle[c]   = !(core_req_valid_i[c] && !clear_q[c]) && (outstanding_q[c] == '0);
      core_meet_o[c] = core_sleep_i[c] && !core_wake_i[c] && slot_idle[c];
    end
  end

  // A returning core (an aborted entry's saved helper, or an independent core that saved its
  // state and named it in its SP register) is cleared once it sleeps with its slot idle; it then
  // boots and its boot code reloads the state.
  assign sp_saved_o      = sp_write_i & ~sp_write_zero_i;
  assign returning_clear = returning_q & core_meet_o & ~grouped;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_returning
    if (!rst_ni) begin
      returning_q <= '0;
    end else begin
      returning_q <= (returning_q & ~returning_clear) | sl_returning_i
                   | (sp_saved_o & ~grouped & ~pending_i);
    end
  end

  // The clear comes in the first cycle of the new (independent) mode, one cycle long; the hold
  // stays on in that cycle so that nothing the core computed before the clear leaves its slot.
  // The recovery unit's clear (a flop) passes straight to the members.
  assign clear_d = sl_clear_i | returning_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_clear
    if (!rst_ni) begin
      clear_q <= '0;
      hold_q  <= '0;
    end else begin
      clear_q <= clear_d;
      hold_q  <= hold_d;
    end
  end

  assign clear_o      = clear_q;
  assign clear_next_o = clear_d;
  assign returning_o  = returning_q;

  // ---------------------------------------------------------------------------------------------
  // Started state, reservation clears
  // ---------------------------------------------------------------------------------------------

  // A core has started once its fetch enable input was 1 since reset or its last clear; from
  // then on it may fetch, and a mode change joins or parts it only through the split-lock state
  // machine.
  logic [NumCores-1:0] started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_started
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        started_q[c] <= !core_clear_o[c] && (started_q[c] || core_fetch_en_i[c]);
      end
    end
  end

  for (genvar k = 0; k < NumPairs; k++) begin : gen_pair_started
    localparam int unsigned Member0 = dl_pkg::dl_pair_member(Cfg, k, 0);
    localparam int unsigned Member1 = dl_pkg::dl_pair_member(Cfg, k, 1);
    assign pair_started_o[k] = started_q[Member0] || started_q[Member1];
  end

  for (genvar k = 0; k < NumTriples; k++) begin : gen_triple_started
    localparam int unsigned Member0 = dl_pkg::dl_triple_member(Cfg, k, 0);
    localparam int unsigned Member1 = dl_pkg::dl_triple_member(Cfg, k, 1);
    localparam int unsigned Member2 = dl_pkg::dl_triple_member(Cfg, k, 2);
    assign triple_started_o[k] = started_q[Member0] || started_q[Member1] || started_q[Member2];
  end

  // Every member's LR/SC reservation is cleared when its group's mode changes and when its group
  // is released after a sequence; the pulse comes in the next cycle.
  logic [NumCores-1:0] resv_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_resv_clear
    if (!rst_ni) begin
      resv_clear_q <= '0;
    end else begin
      resv_clear_q <= sl_resv_clear_i;
    end
  end

  assign resv_clear_o = resv_clear_q;

`ifndef SYNTHESIS
  // Every clear comes with the hold, so that nothing from before the clear leaves; the recovery
  // unit clears a group only while it holds it; the gates' membership flops are the membership.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (core_clear_o & ~core_hold_o) == '0)
  else $error("dl_hmr_core_state: core cleared without a hold");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rec_clear_i & ~rec_hold_i) == '0)
  else $error("dl_hmr_core_state: recovery clear without its hold");
  for (genvar c = 0; c < NumCores; c++) begin : gen_assert_gate_flops
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      gen_core_hold[c].u_hold_gate.pair_member_q == sel_pair_i[c]
      && gen_core_hold[c].u_hold_gate.triple_member_q == sel_triple_i[c]
      && gen_core_hold[c].u_clear_gate.pair_member_q == sel_pair_i[c]
      && gen_core_hold[c].u_clear_gate.triple_member_q == sel_triple_i[c])
    else $error("dl_hmr_core_state: core %0d: gate membership flops differ from the membership", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      gen_core_hold[c].u_clear_gate.gen_base_flop.base_q == clear_q[c])
    else $error("dl_hmr_core_state: core %0d: clear gate's copy differs from clear_q", c);
  end
  // A returning core is cleared only while independent, asleep and idle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (returning_clear & grouped) == '0)
  else $error("dl_hmr_core_state: returning core cleared in a group");
  // A slot answers only what it granted, and the count does not overflow.
  for (genvar s = 0; s < NumCores; s++) begin : gen_assert_outstanding
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_rsp_valid_i[s] |-> outstanding_q[s] != '0)
    else $error("dl_hmr_core_state: slot %0d response without an outstanding access", s);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_gnt_i[s] && !slot_rsp_valid_i[s] |-> outstanding_q[s] != '1)
    else $error("dl_hmr_core_state: slot %0d outstanding count overflows", s);
  end
`endif

endmodule
