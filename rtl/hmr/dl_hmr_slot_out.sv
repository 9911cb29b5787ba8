// dl_hmr_slot_out: slot output stage of the redundancy unit. Slot s carries core s's bundle, the
// checked bundle of the pair or the voted bundle of the triple whose main slot it is, or nothing
// (a helper's slot), by the registered one-hot select of the slot: one AND-OR per bit. The data
// request valid is the head of the scratchpad grant loop: the members' valids meet registered
// pass terms (the select without this unit's clear; for a group, ANDed with its held flop and the
// sequence hold, all flops) in one kept gate (dl_hmr_req_gate), so a valid crosses two gates. A
// forced fetch kill discards the answers the slot's L0 still owes in the first cycle of a lock, in
// a recovery clear and in a clear of the slot's core by this unit; a cleared core's slot presents
// no fetch, flush or cancel.
// Latency: combinational from the bundles to slot_out_o; the pass terms are registered from the
// next cycle's selects and clears. No handshake.
module dl_hmr_slot_out #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter  type             core_out_t = dl_hmr_pkg::core_out_t,
  localparam int unsigned     NumCores   = Cfg.NumCores,
  localparam int unsigned     GroupSlots = dl_pkg::dl_group_slots(Cfg),
  localparam int unsigned     NumPairs   = dl_pkg::dl_num_pairs(Cfg),
  localparam int unsigned     NumTriples = dl_pkg::dl_num_triples(Cfg)
) (
  // clock and reset
  input  logic                            clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                            rst_ni,
  // verilator lint_on SYNCASYNCNET
  // bundles: the cores', the pairs' checked and the triples' voted
  input  core_out_t [  NumCores-1:0]      core_out_i,
  input  core_out_t [  NumPairs-1:0]      pair_out_i,
  input  core_out_t [NumTriples-1:0]      triple_out_i,
  // group state (flops)
  input  logic      [  NumPairs-1:0]      pair_held_i,
  input  logic      [NumTriples-1:0]      triple_held_i,
  input  logic      [GroupSlots-1:0]      seq_hold_i,       // recovery hold or lock
  input  logic      [GroupSlots-1:0]      rec_clear_i,      // recovery clear of the group
  input  logic      [GroupSlots-1:0]      lock_start_i,     // first cycle of a lock
  // registered selects of this cycle and the selects of the next cycle
  input  logic      [  NumCores-1:0][3:0] slot_sel_i,
  input  logic      [  NumCores-1:0][3:0] slot_sel_next_i,
  // clears of the cores by this unit: this cycle's (flops) and the next cycle's
  input  logic      [  NumCores-1:0]      clear_i,
  input  logic      [  NumCores-1:0]      clear_next_i,
  // to the slots
  output core_out_t [  NumCores-1:0]      slot_out_o
);

  import dl_hmr_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_hmr_slot_out: invalid configuration");
  end

  localparam int unsigned OutBits = $bits(core_out_t);

  typedef logic [OutBits-1:0] out_vec_t;

  // Per slot, zero-extended from the group vectors: slot s >= NumPairs is no pair's main slot,
  // s >= NumTriples no triple's; the constant zeros remove the unused terms in synthesis.
  core_out_t [  NumCores-1:0] main_pair_out;
  core_out_t [  NumCores-1:0] main_triple_out;
  logic      [  NumCores-1:0] main_pair_held;
  logic      [  NumCores-1:0] main_triple_held;
  logic      [  NumCores-1:0] main_pair_helper_valid;
  logic      [  NumCores-1:0] main_triple_valid1;
  logic      [  NumCores-1:0] main_triple_valid2;
  logic      [  NumCores-1:0] main_seq_hold;
  logic      [  NumCores-1:0] main_rec_clear;
  logic      [  NumCores-1:0] main_lock_start;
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

  assign main_pair_out          = {{(NumCores - NumPairs) * OutBits{1'b0}}, pair_out_i};
  assign main_triple_out        = {{(NumCores - NumTriples) * OutBits{1'b0}}, triple_out_i};
  assign main_pair_held         = NumCores'(pair_held_i);
  assign main_triple_held       = NumCores'(triple_held_i);
  assign main_pair_helper_valid = NumCores'(pair_helper_valid);
  assign main_triple_valid1     = NumCores'(triple_valid1);
  assign main_triple_valid2     = NumCores'(triple_valid2);
  assign main_seq_hold          = NumCores'(seq_hold_i);
  assign main_rec_clear         = NumCores'(rec_clear_i);
  assign main_lock_start        = NumCores'(lock_start_i);

  // The pass terms: the slot selects without this unit's clear, registered from their next
  // state, so that the members' request valids meet flops alone in the slot's request gate.
  logic [NumCores-1:0][3:0] slot_pass_d;
  logic [NumCores-1:0][3:0] slot_pass_q;

  for (genvar s = 0; s < NumCores; s++) begin : gen_slot_pass
    assign slot_pass_d[s][SelOwn]    = slot_sel_next_i[s][SelOwn] && !clear_next_i[s];
    assign slot_pass_d[s][SelPair]   = slot_sel_next_i[s][SelPair] && !clear_next_i[s];
    assign slot_pass_d[s][SelTriple] = slot_sel_next_i[s][SelTriple] && !clear_next_i[s];
    assign slot_pass_d[s][SelIdle]   = 1'b0;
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
    logic     helper;

    assign own_part    = out_vec_t'(core_out_i[s]) & {OutBits{slot_sel_i[s][SelOwn]}};
    assign pair_part   = out_vec_t'(main_pair_out[s]) & {OutBits{slot_sel_i[s][SelPair]}};
    assign triple_part = out_vec_t'(main_triple_out[s]) & {OutBits{slot_sel_i[s][SelTriple]}};
    assign helper      = slot_sel_i[s][SelIdle];

    // The data request valid is the head of the grant loop. The hold terms (held state, clear,
    // sequence hold: all flops; the recovery unit's hold is a flop there) are in the pass terms,
    // and the pair's AND and the triple's majority of the members' valids meet the pass terms in
    // one small function of its own (dl_hmr_req_gate), so that a valid crosses two gates. It
    // equals the selected, gated bundle's valid (asserted).
    assign pass_pair   = slot_pass_q[s][SelPair] && !main_seq_hold[s] && !main_pair_held[s];
    assign pass_triple = slot_pass_q[s][SelTriple] && !main_seq_hold[s] && !main_triple_held[s];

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
    assign force_kill = ((main_rec_clear[s] || main_lock_start[s]) && !helper) || clear_i[s];

    always_comb begin : proc_select
      slot_out_o[s] = core_out_t'(own_part | pair_part | triple_part);
      if (force_kill) slot_out_o[s].fetch_kill = 1'b1;
      // A core cleared by this unit is held in that cycle: nothing it computed leaves.
      if (clear_i[s]) begin
        slot_out_o[s].fetch_req_valid = 1'b0;
        slot_out_o[s].icache_flush    = 1'b0;
        slot_out_o[s].data_cancel     = 1'b0;
      end
      slot_out_o[s].data_req_valid = req_valid;
    end

`ifndef SYNTHESIS
    // The folded request valid is the selected bundle's gated valid.
    logic selected_valid;
    assign selected_valid = ((core_out_i[s].data_req_valid && slot_sel_i[s][SelOwn])
                          || (main_pair_out[s].data_req_valid && slot_sel_i[s][SelPair])
                          || (main_triple_out[s].data_req_valid && slot_sel_i[s][SelTriple]))
                         && !clear_i[s];

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_out_o[s].data_req_valid == selected_valid)
    else $error("dl_hmr_slot_out: slot %0d request valid differs from its selected bundle", s);

    // The registered pass terms equal the select without this unit's clear.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_pass_q[s][SelOwn] == (slot_sel_i[s][SelOwn] && !clear_i[s])
      && slot_pass_q[s][SelPair] == (slot_sel_i[s][SelPair] && !clear_i[s])
      && slot_pass_q[s][SelTriple] == (slot_sel_i[s][SelTriple] && !clear_i[s]))
    else $error("dl_hmr_slot_out: pass term of slot %0d differs from its select and clear", s);

    // Every clear of the slot's core by this unit kills the slot's pending fetch.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i[s] |-> slot_out_o[s].fetch_kill && !slot_out_o[s].fetch_req_valid)
    else $error("dl_hmr_slot_out: slot %0d cleared without a fetch kill", s);
`endif
  end

endmodule
