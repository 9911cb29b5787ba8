// dl_event_plic_tree: highest-priority search of one interrupt-controller target.
// Eligible lines: pending, enabled and of non-zero priority. A binary tree of compare-select
// nodes over (priority, line); the lower line wins a tie. Priority 0 marks "no line", so an
// ineligible leaf enters the tree with priority 0 and never wins over an eligible one.
// Pipeline: stage 1 masks the 64 leaves and runs three levels (64 -> 8) into a register; stage 2
// runs three levels (8 -> 1) and compares the winner with the threshold into the output
// registers. Latency: the outputs of cycle n + 2 reflect the inputs pending, enable and priority
// of cycle n and the threshold of cycle n + 1. No handshake.
module dl_event_plic_tree #(
  localparam int unsigned NumLines    = dl_event_pkg::NumLines,
  localparam int unsigned LineIdxBits = dl_event_pkg::LineIdxBits,
  localparam int unsigned PrioBits    = dl_event_pkg::PrioBits
) (
  // clock and reset
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // gateway state and the target's configuration
  input  logic [   NumLines-1:0]               pending_i,
  input  logic [   NumLines-1:0]               enable_i,
  input  logic [   NumLines-1:0][PrioBits-1:0] prio_i,
  input  logic [   PrioBits-1:0]               threshold_i,
  // search result, registered
  output logic                                 top_valid_o,
  output logic [LineIdxBits-1:0]               top_line_o,
  output logic [   PrioBits-1:0]               top_prio_o,
  output logic                                 irq_o         // top priority above the threshold
);

  localparam int unsigned Groups = 8;  // stage-1 results, one per group of eight lines
  localparam int unsigned GroupLines = NumLines / Groups;

  if (NumLines != Groups * GroupLines || GroupLines != 8) begin : gen_size_check
    $fatal(1, "dl_event_plic_tree: the two stages are sized for 64 lines");
  end

  typedef struct packed {
    logic [PrioBits-1:0]    prio;  // 0: no eligible line
    logic [LineIdxBits-1:0] line;
  } node_t;

  // One compare-select node: the left (lower-numbered) input wins a tie.
  function automatic node_t pick(node_t left, node_t right);
    return (left.prio >= right.prio) ? left : right;
  endfunction

  // Three levels of nodes over eight inputs (lowest index is leftmost).
  function automatic node_t best_of_8(node_t [7:0] leaves);
    node_t [3:0] level1;
    node_t [1:0] level2;
    for (int unsigned i = 0; i < 4; i++) begin
      level1[i] = pick(leaves[2*i], leaves[2*i+1]);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      level2[i] = pick(level1[2*i], level1[2*i+1]);
    end
    return pick(level2[0], level2[1]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stage 1: leaves and three levels per group of eight lines
  // ---------------------------------------------------------------------------------------------

  node_t [Groups-1:0] stage1_d;
  node_t [Groups-1:0] stage1_q;

  always_comb begin : proc_stage1
    for (int unsigned g = 0; g < Groups; g++) begin
      node_t [7:0] leaves;
      for (int unsigned i = 0; i < GroupLines; i++) begin
        int unsigned l;
        l              = g * GroupLines + i;
        leaves[i].prio = (pending_i[l] && enable_i[l]) ? prio_i[l] : '0;
        leaves[i].line = LineIdxBits'(l);
      end
      stage1_d[g] = best_of_8(leaves);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stage1_reg
    if (!rst_ni) begin
      stage1_q <= '0;
    end else begin
      stage1_q <= stage1_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: three levels over the groups, threshold compare
  // ---------------------------------------------------------------------------------------------

  node_t top_d;
  node_t top_q;
  logic  irq_q;

  assign top_d = best_of_8(stage1_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stage2_reg
    if (!rst_ni) begin
      top_q <= '0;
      irq_q <= 1'b0;
    end else begin
      top_q <= top_d;
      irq_q <= (top_d.prio > threshold_i);
    end
  end

  assign top_valid_o = (top_q.prio != '0);
  assign top_line_o  = top_q.line;
  assign top_prio_o  = top_q.prio;
  assign irq_o       = irq_q;

`ifndef SYNTHESIS
  // The interrupt is raised only for a valid top line.
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o |-> top_valid_o)
  else $error("dl_event_plic_tree: interrupt without an eligible line");
`endif

endmodule
