// m20_equiv: sequential equivalence of dl_core_ras (gold) and its mutant m20 (gate,
// dl_core_ras_gate, made by dv/mutants/mutants.py) as the branch predictor sees it: the same
// inputs into both from reset; valid_o equal in every cycle and top_o equal whenever valid_o is
// high (dl_core_bpred takes top_o only with valid_o: pred_target_o). Both start from the same
// register values (zero, set by the proof script) and reset is asserted in the first cycle.
module m20_equiv (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        clear_i,
  input logic        push_i,
  input logic        pop_i,
  input logic        op_valid_i,
  input logic [31:1] push_addr_i,
  input logic        resolved_push_i,
  input logic        resolved_pop_i,
  input logic [31:1] resolved_push_addr_i,
  input logic        restore_i
);
  logic        gold_valid;
  logic [31:1] gold_top;
  logic        gate_valid;
  logic [31:1] gate_top;

  dl_core_ras #(
    .Cfg(dl_pkg::DlCfgBoardMgmt)
  ) u_gold (
    .clk_i,
    .rst_ni,
    .clear_i,
    .push_i,
    .pop_i,
    .op_valid_i,
    .push_addr_i,
    .resolved_push_i,
    .resolved_pop_i,
    .resolved_push_addr_i,
    .restore_i,
    .valid_o(gold_valid),
    .top_o  (gold_top)
  );

  dl_core_ras_gate #(
    .Cfg(dl_pkg::DlCfgBoardMgmt)
  ) u_gate (
    .clk_i,
    .rst_ni,
    .clear_i,
    .push_i,
    .pop_i,
    .op_valid_i,
    .push_addr_i,
    .resolved_push_i,
    .resolved_pop_i,
    .resolved_push_addr_i,
    .restore_i,
    .valid_o(gate_valid),
    .top_o  (gate_top)
  );

  // reset in the first cycle
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  always_comb begin
    if (!first_q) assert ((gold_valid == gate_valid) && (!gold_valid || (gold_top == gate_top)));
  end
endmodule
