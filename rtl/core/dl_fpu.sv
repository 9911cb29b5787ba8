// dl_fpu: single-precision Zfinx floating-point unit (IEEE 754 binary32, subnormals in
// hardware, canonical NaN, five rounding modes, fflags per result).
// Pipelined operations (all but divide and square root): one accepted per cycle, offered on
// rsp_o FpuPipeLatency = 4 cycles later: stage registers 1 to 3 (dl_fpu_fma or dl_fpu_misc by
// the operation) and the result register. Divide and square root: dl_fpu_divsqrt, one at a
// time, beside the pipeline, into its own result register.
// Result register: a waiting divide or square root result is loaded first and the pipeline
// holds for that cycle; while rsp_valid_o is high and rsp_ready_i low every stage holds.
// Handshakes: req_i accepted at an edge with req_valid_i && req_ready_o. req_ready_o depends on
// the state, on req_i.op, on rsp_ready_i (through the hold) and on flush_i, never on
// req_valid_i. rsp_o is taken at an edge with rsp_valid_o && rsp_ready_i and stays until then.
// flush_i drops every operation in flight and the offered result; nothing is accepted with it.
// busy_o: an operation in flight or a result offered.
module dl_fpu
  import dl_fpu_pkg::*;
#(
  parameter dl_pkg::dl_cfg_t Cfg   = dl_pkg::DlCfgFlowOffload,
  parameter type             req_t = dl_fpu_req_t,
  parameter type             rsp_t = dl_fpu_rsp_t
) (
  input  logic clk_i,
  // verilator lint_off SYNCASYNCNET
  input  logic rst_ni,       // lint: the disable iff clauses count as a synchronous use
  // verilator lint_on SYNCASYNCNET
  // request
  input  logic req_valid_i,
  input  req_t req_i,
  output logic req_ready_o,
  // result
  output logic rsp_valid_o,
  output rsp_t rsp_o,
  input  logic rsp_ready_i,
  // control
  input  logic flush_i,
  output logic busy_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_fpu: invalid configuration");
  end
  if ($bits(
      req_i.a
    ) != 32 || $bits(
      req_i.rm
    ) != RmBits || $bits(
      req_i.tag
    ) != TagBits) begin : gen_req_check
    $fatal(1, "dl_fpu: req_t needs 32-bit operands, a 3-bit rm and an 8-bit tag");
  end
  if ($bits(
      rsp_o.value
    ) != 32 || $bits(
      rsp_o.flags
    ) != FlagBits || $bits(
      rsp_o.tag
    ) != TagBits) begin : gen_rsp_check
    $fatal(1, "dl_fpu: rsp_t needs a 32-bit value, 5 flags and an 8-bit tag");
  end
  if (FpuPipeLatency != 4) begin : gen_latency_check
    $fatal(1, "dl_fpu: the pipeline has four registers");
  end

  localparam int unsigned Stages = 3;  // stage registers before the result register

  // ---------------------------------------------------------------------------------------------
  // Result register: source select and hold
  // ---------------------------------------------------------------------------------------------

  logic [Stages-1:0] valid_q;  // stage registers 1 to 3 hold an operation
  logic [Stages-1:0] misc_q;  // ... of dl_fpu_misc, else of dl_fpu_fma
  logic              rsp_valid_q;
  logic              ds_done;

  logic              rsp_free;
  logic              take_ds;
  logic              take_pipe;
  logic              advance;
  assign rsp_free  = !rsp_valid_q || rsp_ready_i;
  assign take_ds   = rsp_free && ds_done && !flush_i;
  assign take_pipe = rsp_free && !ds_done && valid_q[Stages-1] && !flush_i;
  // The pipeline moves unless the result register is held or a divide result takes it while
  // the last stage holds an operation.
  assign advance   = rsp_free && !(ds_done && valid_q[Stages-1]);

  // ---------------------------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------------------------

  logic req_divsqrt;
  logic req_misc;
  logic ds_busy;
  assign req_divsqrt = fpu_is_divsqrt(req_i.op);
  assign req_misc    = fpu_is_misc(req_i.op);
  assign req_ready_o = !flush_i && (req_divsqrt ? !ds_busy : advance);

  logic accept;
  logic accept_pipe;
  logic accept_ds;
  assign accept      = req_valid_i && req_ready_o;
  assign accept_pipe = accept && !req_divsqrt;
  assign accept_ds   = accept && req_divsqrt;

  // ---------------------------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      misc_q  <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-2:0], accept_pipe};
      misc_q  <= {misc_q[Stages-2:0], req_misc};
    end
  end

  // Stage load enables of each datapath: only the datapath of the operation loads.
  logic [Stages-1:0] load;
  logic [Stages-1:0] load_fma;
  logic [Stages-1:0] load_misc;
  assign load      = {advance && valid_q[1], advance && valid_q[0], advance && accept_pipe};
  assign load_fma  = load & ~{misc_q[1:0], req_misc};
  assign load_misc = load & {misc_q[1:0], req_misc};

  logic [Stages-1:0][TagBits-1:0] tag_q;
  always_ff @(posedge clk_i) begin
    if (load[0]) tag_q[0] <= req_i.tag;
    if (load[1]) tag_q[1] <= tag_q[0];
    if (load[2]) tag_q[2] <= tag_q[1];
  end

  // ---------------------------------------------------------------------------------------------
  // Datapaths
  // ---------------------------------------------------------------------------------------------

  logic [        31:0] fma_result;
  logic [FlagBits-1:0] fma_flags;
  logic [        31:0] misc_result;
  logic [FlagBits-1:0] misc_flags;

  dl_fpu_fma i_fma (
    .clk_i   (clk_i),
    .en_i    (load_fma),
    .op_i    (req_i.op),
    .rm_i    (req_i.rm),
    .a_i     (req_i.a),
    .b_i     (req_i.b),
    .c_i     (req_i.c),
    .result_o(fma_result),
    .flags_o (fma_flags)
  );

  dl_fpu_misc i_misc (
    .clk_i   (clk_i),
    .en_i    (load_misc),
    .op_i    (req_i.op),
    .rm_i    (req_i.rm),
    .a_i     (req_i.a),
    .b_i     (req_i.b),
    .result_o(misc_result),
    .flags_o (misc_flags)
  );

  logic [        31:0] ds_result;
  logic [FlagBits-1:0] ds_flags;
  logic [ TagBits-1:0] ds_tag;

  dl_fpu_divsqrt i_divsqrt (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .start_i (accept_ds),
    .sqrt_i  (req_i.op == FpuSqrt),
    .rm_i    (req_i.rm),
    .a_i     (req_i.a),
    .b_i     (req_i.b),
    .tag_i   (req_i.tag),
    .flush_i (flush_i),
    .busy_o  (ds_busy),
    .done_o  (ds_done),
    .result_o(ds_result),
    .flags_o (ds_flags),
    .tag_o   (ds_tag),
    .take_i  (take_ds)
  );

  // ---------------------------------------------------------------------------------------------
  // Result register
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (flush_i) begin
      rsp_valid_q <= 1'b0;
    end else if (rsp_free) begin
      rsp_valid_q <= take_ds || take_pipe;
    end
  end

  rsp_t rsp_q;
  always_ff @(posedge clk_i) begin
    if (take_ds) begin
      rsp_q.value <= ds_result;
      rsp_q.flags <= ds_flags;
      rsp_q.tag   <= ds_tag;
    end else if (take_pipe) begin
      rsp_q.value <= misc_q[Stages-1] ? misc_result : fma_result;
      rsp_q.flags <= misc_q[Stages-1] ? misc_flags : fma_flags;
      rsp_q.tag   <= tag_q[Stages-1];
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;
  assign busy_o      = (valid_q != '0) || rsp_valid_q || ds_busy;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // An offered result stays until taken or flushed.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_valid_o && !rsp_ready_i && !flush_i) |=> (rsp_valid_o && $stable(
    rsp_o
  )))
  else $error("dl_fpu: offered result changed before it was taken");
  // No divide or square root is accepted while one is in flight or its result waits.
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_ds |-> !ds_busy)
  else $error("dl_fpu: divide or square root accepted while one is in flight");
  // Nothing is accepted in a flush cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !accept)
  else $error("dl_fpu: operation accepted with flush");
  // The result register takes one source at a time.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({take_ds, take_pipe}))
  else $error("dl_fpu: two result sources selected");
  // Pipelined operations in flight: accepted, not yet in the result register, not flushed. The
  // stage valid bits count them, and there are never more than the stages.
  logic [2:0] in_flight_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (flush_i) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 3'(accept_pipe) - 3'(take_pipe);
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_flight_q == 3'($countones(
    valid_q
  ))) && (in_flight_q <= 3'(Stages)))
  else $error("dl_fpu: pipeline occupancy wrong or above its stages");
  // A held pipeline keeps its operations.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!advance && !flush_i) |=> $stable(
    valid_q
  ))
  else $error("dl_fpu: held pipeline changed");
  // The request is known whenever it is offered.
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !$isunknown(req_i.op))
  else $error("dl_fpu: unknown operation offered");
`endif

endmodule
