// dl_core_bpred: next-fetch-block prediction of the IF stage and predictor training.
// Lookup, combinational in the fetch cycle: the BTB entry of the fetch block, when its branch
// ends at or after the first fetched halfword, names the block's predicted branch; a
// conditional one is taken when the gshare counter at (block address xor folded history) says
// so, every other kind always; a return takes its target from the return stack. The block ends
// at the branch (pred_end_o) when taken, else at its last halfword.
// Speculative update when the fetch is accepted (fire_i, the request presented, and
// fire_ready_i, its late acceptance): the history shifts in the direction of a predicted
// conditional branch, calls push the return address, returns pop; a resolved copy of the return
// stack follows the reports and repairs it on redirect_i. fire_ready_i selects last between
// the next history and return stack computed for both outcomes.
// History repair: redirect_i loads the history after the last mispredicted branch reported on
// bp_update_i (same cycle or earlier); fix_valid_i (the align stage's own refetch) loads
// fix_ghr_i. Training: bp_update_i is registered and written into the BHT and BTB one cycle
// later (taken branches and jumps allocate; a predicted non-branch is invalidated).
module dl_core_bpred #(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,
  input logic hold_i,
  // lookup for the current fetch address
  input logic [31:1] fetch_pc_i,
  input logic suppress_i,  // no prediction for this block
  output logic pred_taken_o,
  output logic [1:0] pred_end_o,
  output logic [31:1] pred_target_o,
  output logic [dl_core_pkg::GhrBits-1:0] ghr_o,  // history used by this lookup
  // speculative update and repair
  input logic fire_i,  // the request is presented and not flushed
  input logic fire_ready_i,  // late: it is accepted
  input logic redirect_i,
  input logic fix_valid_i,
  input logic [dl_core_pkg::GhrBits-1:0] fix_ghr_i,
  input logic [31:1] fix_end_i,  // remove this BTB entry
  // training from the back end
  // verilator lint_off UNUSEDSIGNAL
  input dl_core_pkg::bp_update_t bp_update_i  // bit 0 of pc and target is 0
  // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned GhrBits = dl_core_pkg::GhrBits;
  localparam int unsigned BhtIdxBits = $clog2(Cfg.BhtEntries);
  localparam logic [1:0] LastHalfword = 2'd3;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_bpred: invalid configuration");
  end

  typedef logic [GhrBits-1:0] ghr_t;
  typedef logic [BhtIdxBits-1:0] bht_idx_t;

  // gshare index: the block address bits above the 8-byte offset xor the history folded onto
  // the index width (every history bit lands on bit position i mod index width).
  function automatic bht_idx_t bht_index(bht_idx_t block_bits, ghr_t ghr);
    bht_idx_t folded;
    folded = block_bits;
    for (int unsigned i = 0; i < GhrBits; i++) begin
      folded[i%BhtIdxBits] ^= ghr[i];
    end
    return folded;
  endfunction

  // History after a resolved branch: conditional branches shift their outcome in.
  function automatic ghr_t ghr_after(ghr_t ghr, logic is_cond, logic outcome);
    return is_cond ? {ghr[GhrBits-2:0], outcome} : ghr;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------------------------

  ghr_t        ghr_q;
  ghr_t        ghr_d;
  ghr_t        repair_q;
  ghr_t        repair_d;
  logic        btb_hit;
  logic [ 1:0] btb_offset;
  logic [31:1] btb_target;
  logic        btb_is_cond;
  logic        btb_is_call;
  logic        btb_is_ret;
  logic        bht_taken;
  logic        ras_valid;
  logic [31:1] ras_top;
  logic        hit;
  logic        taken;
  logic [31:1] return_addr;
  logic        ras_push;
  logic        ras_pop;

  assign ghr_o         = ghr_q;

  // The predicted branch must end at or after the first fetched halfword of the block.
  assign hit           = btb_hit && (btb_offset >= fetch_pc_i[2:1]) && !suppress_i;
  assign taken         = hit && (!btb_is_cond || bht_taken);

  assign pred_taken_o  = taken;
  assign pred_end_o    = taken ? btb_offset : LastHalfword;
  assign pred_target_o = (btb_is_ret && ras_valid) ? ras_top : btb_target;

  // The return address follows the call's last halfword.
  assign return_addr   = {fetch_pc_i[31:3], btb_offset} + 30'd1;
  // Push and pop if the request is accepted; the return stack applies them with fire_ready_i.
  assign ras_push      = fire_i && taken && btb_is_call;
  assign ras_pop       = fire_i && taken && btb_is_ret;

  // ---------------------------------------------------------------------------------------------
  // Global history: speculative at prediction, repaired on redirect
  // ---------------------------------------------------------------------------------------------

  // A mispredict report in the redirect cycle is used at once.
  always_comb begin
    repair_d = repair_q;
    if (bp_update_i.valid && bp_update_i.mispredict) begin
      repair_d = ghr_after(bp_update_i.ghr, bp_update_i.is_cond, bp_update_i.taken);
    end
  end

  // Index 1: the request is accepted, 0: it is not; fire_ready_i selects.
  ghr_t [1:0] ghr_if;
  for (genvar k = 0; k < 2; k++) begin : gen_ghr_outcome
    always_comb begin
      ghr_if[k] = ghr_q;
      if (redirect_i) begin
        ghr_if[k] = repair_d;
      end else if (fix_valid_i) begin
        ghr_if[k] = fix_ghr_i;
      end else if ((k == 1) && fire_i && hit && btb_is_cond) begin
        ghr_if[k] = {ghr_q[GhrBits-2:0], taken};
      end
    end
  end

  dl_core_late_sel #(
    .T(ghr_t)
  ) u_ghr_sel (
    .sel_i (fire_ready_i),
    .one_i (ghr_if[1]),
    .zero_i(ghr_if[0]),
    .y_o   (ghr_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghr_q    <= '0;
      repair_q <= '0;
    end else if (clear_i) begin
      ghr_q    <= '0;
      repair_q <= '0;
    end else begin
      ghr_q    <= ghr_d;
      repair_q <= repair_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Training, one cycle after the report
  // ---------------------------------------------------------------------------------------------

  // The fields of the report that training uses.
  typedef struct packed {
    logic [31:1] pc;
    logic        compressed;
    logic        is_cond;
    logic        is_call;
    logic        is_ret;
    logic        taken;
    logic [31:1] target;
    ghr_t        ghr;
  } train_t;

  train_t        upd_q;
  logic          upd_valid_q;
  logic   [31:1] upd_end;
  logic          fix_inv_q;
  logic   [31:1] fix_end_q;
  logic          btb_inv_valid;
  logic   [31:1] btb_inv_end;
  logic          upd_not_branch;

  // While held the back end is frozen and reports nothing new.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
      fix_inv_q   <= 1'b0;
    end else if (clear_i) begin
      upd_valid_q <= 1'b0;
      fix_inv_q   <= 1'b0;
    end else begin
      upd_valid_q <= bp_update_i.valid && !hold_i;
      fix_inv_q   <= fix_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bp_update_i.valid) begin
      upd_q.pc         <= bp_update_i.pc[31:1];
      upd_q.compressed <= bp_update_i.compressed;
      upd_q.is_cond    <= bp_update_i.is_cond;
      upd_q.is_call    <= bp_update_i.is_call;
      upd_q.is_ret     <= bp_update_i.is_ret;
      upd_q.taken      <= bp_update_i.taken;
      upd_q.target     <= bp_update_i.target[31:1];
      upd_q.ghr        <= bp_update_i.ghr;
    end
    if (fix_valid_i) begin
      fix_end_q <= fix_end_i;
    end
  end

  // The BTB and the BHT are indexed by the block holding the branch's last halfword.
  assign upd_end        = upd_q.pc + {30'd0, !upd_q.compressed};
  // A predicted-taken instruction that is no branch is reported not taken and not conditional.
  assign upd_not_branch = upd_valid_q && !upd_q.taken && !upd_q.is_cond;
  assign btb_inv_valid  = upd_not_branch || fix_inv_q;
  assign btb_inv_end    = upd_not_branch ? upd_end : fix_end_q;

  // ---------------------------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------------------------

  dl_core_btb #(
    .Cfg(Cfg)
  ) u_btb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear_i),
    .rd_block_i  (fetch_pc_i[31:3]),
    .rd_hit_o    (btb_hit),
    .rd_offset_o (btb_offset),
    .rd_target_o (btb_target),
    .rd_is_cond_o(btb_is_cond),
    .rd_is_call_o(btb_is_call),
    .rd_is_ret_o (btb_is_ret),
    .wr_valid_i  (upd_valid_q && upd_q.taken),
    .wr_end_i    (upd_end),
    .wr_target_i (upd_q.target),
    .wr_is_cond_i(upd_q.is_cond),
    .wr_is_call_i(upd_q.is_call),
    .wr_is_ret_i (upd_q.is_ret),
    .inv_valid_i (btb_inv_valid),
    .inv_end_i   (btb_inv_end)
  );

  dl_core_bht #(
    .Cfg(Cfg)
  ) u_bht (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .rd_idx_i   (bht_index(fetch_pc_i[BhtIdxBits+2:3], ghr_q)),
    .rd_taken_o (bht_taken),
    .upd_valid_i(upd_valid_q && upd_q.is_cond),
    .upd_idx_i  (bht_index(upd_end[BhtIdxBits+2:3], upd_q.ghr)),
    .upd_taken_i(upd_q.taken)
  );

  // The resolved return stack follows the calls and returns in the reports (program order;
  // nothing is reported while held); a back-end redirect repairs the speculative one from it.
  logic        res_push;
  logic        res_pop;
  logic [31:1] res_return_addr;
  assign res_push = bp_update_i.valid && bp_update_i.is_call && !hold_i;
  assign res_pop = bp_update_i.valid && bp_update_i.is_ret && !hold_i;
  assign res_return_addr = bp_update_i.pc[31:1] +
                           {29'd0, !bp_update_i.compressed, bp_update_i.compressed};

  dl_core_ras #(
    .Cfg(Cfg)
  ) u_ras (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .clear_i             (clear_i),
    .push_i              (ras_push),
    .pop_i               (ras_pop),
    .op_valid_i          (fire_ready_i),
    .push_addr_i         (return_addr),
    .resolved_push_i     (res_push),
    .resolved_pop_i      (res_pop),
    .resolved_push_addr_i(res_return_addr),
    .restore_i           (redirect_i),
    .valid_o             (ras_valid),
    .top_o               (ras_top)
  );

endmodule
