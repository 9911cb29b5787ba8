// dl_core_ras: return-address stack of Cfg.RasDepth entries in flops, circular: a push beyond
// the depth overwrites the oldest entry, a pop of an empty stack does nothing.
// Two copies: the speculative stack, pushed and popped at prediction (push_i, pop_i), and the
// resolved stack, pushed and popped by the calls and returns that EX resolves (resolved_*_i,
// in program order). restore_i (a back-end redirect) loads the speculative stack from the
// resolved one, including a resolved operation of the same cycle, so that a mispredicted call
// or return, or the predictions fetched behind a mispredict, leave no trace.
// top_o/valid_o: combinational from the registers (the most recent return address). A push
// writes above the top, a pop removes the top, both together replace the top (a jalr that
// returns and calls). Effective at the clock edge when op_valid_i is high; restore_i wins over
// push_i and pop_i. op_valid_i may arrive late (the fetch acceptance): the speculative stack's
// next state is computed with and without the operation, and op_valid_i selects last.
// The pointers and the fill counts reset asynchronously and clear synchronously on clear_i;
// the entries are data.
module dl_core_ras #(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        clear_i,
  // speculative stack operations
  input  logic        push_i,
  input  logic        pop_i,
  input  logic        op_valid_i,            // late: push_i and pop_i take effect
  input  logic [31:1] push_addr_i,
  // resolved stack operations and repair
  input  logic        resolved_push_i,
  input  logic        resolved_pop_i,
  input  logic [31:1] resolved_push_addr_i,
  input  logic        restore_i,
  // top of the speculative stack
  output logic        valid_o,
  output logic [31:1] top_o
);

  localparam int unsigned Depth = Cfg.RasDepth;
  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_ras: invalid configuration");
  end
  if (!dl_pkg::dl_is_pow2(Depth)) begin : gen_depth_check
    $fatal(1, "dl_core_ras: depth must be a power of two");
  end

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [CountBits-1:0] count_t;

  // One stack operation: next top pointer and fill count, and the entry written, if any.
  typedef struct packed {
    ptr_t   top;
    count_t count;
    logic   write;
    ptr_t   write_idx;
  } ras_op_t;

  function automatic ras_op_t ras_op(input ptr_t top, input count_t count, input logic push,
                                     input logic pop);
    ras_op_t r;
    r.top       = top;
    r.count     = count;
    r.write     = 1'b0;
    r.write_idx = top;
    if (push && pop) begin
      r.write = 1'b1;
      if (count == '0) r.count = CountBits'(1);
    end else if (push) begin
      r.top       = top + PtrBits'(1);
      r.write     = 1'b1;
      r.write_idx = top + PtrBits'(1);
      if (count != CountBits'(Depth)) r.count = count + CountBits'(1);
    end else if (pop && (count != '0)) begin
      r.top   = top - PtrBits'(1);
      r.count = count - CountBits'(1);
    end
    return r;
  endfunction

  logic    [Depth-1:0][31:1] entry_q;
  ptr_t                      top_q;
  count_t                    count_q;
  logic    [Depth-1:0][31:1] res_entry_q;
  ptr_t                      res_top_q;
  count_t                    res_count_q;
  ras_op_t                   spec_op;
  ras_op_t                   res_op;
  logic    [Depth-1:0][31:1] res_entry_d;

  assign valid_o = (count_q != '0);
  assign top_o   = entry_q[top_q];

  assign spec_op = ras_op(top_q, count_q, push_i, pop_i);
  assign res_op  = ras_op(res_top_q, res_count_q, resolved_push_i, resolved_pop_i);

  always_comb begin
    res_entry_d = res_entry_q;
    if (res_op.write) res_entry_d[res_op.write_idx] = resolved_push_addr_i;
  end

  // The speculative stack's next state, index 1 with the operation, 0 without it.
  typedef struct packed {
    ptr_t                   top;
    count_t                 count;
    logic [Depth-1:0][31:1] entry;
  } spec_state_t;

  spec_state_t [1:0] spec_d;
  spec_state_t       spec_next;
  ras_op_t     [1:0] op;
  assign op[1] = spec_op;
  assign op[0] = '{top: top_q, count: count_q, write: 1'b0, write_idx: top_q};

  for (genvar k = 0; k < 2; k++) begin : gen_op_outcome
    always_comb begin
      spec_d[k].top   = op[k].top;
      spec_d[k].count = op[k].count;
      spec_d[k].entry = entry_q;
      if (op[k].write) spec_d[k].entry[op[k].write_idx] = push_addr_i;
      if (restore_i) begin
        spec_d[k].top   = res_op.top;
        spec_d[k].count = res_op.count;
        spec_d[k].entry = res_entry_d;
      end
      if (clear_i) begin
        spec_d[k].top   = '0;
        spec_d[k].count = '0;
      end
    end
  end

  dl_core_late_sel #(
    .T(spec_state_t)
  ) u_spec_sel (
    .sel_i (op_valid_i),
    .one_i (spec_d[1]),
    .zero_i(spec_d[0]),
    .y_o   (spec_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_q       <= '0;
      count_q     <= '0;
      res_top_q   <= '0;
      res_count_q <= '0;
    end else begin
      top_q   <= spec_next.top;
      count_q <= spec_next.count;
      if (clear_i) begin
        res_top_q   <= '0;
        res_count_q <= '0;
      end else begin
        res_top_q   <= res_op.top;
        res_count_q <= res_op.count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= spec_next.entry;
    if (res_op.write) begin
      res_entry_q[res_op.write_idx] <= resolved_push_addr_i;
    end
  end

endmodule
