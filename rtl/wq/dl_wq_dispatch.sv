// dl_wq_dispatch: the pop side of the work-queue dispatcher. Keeps at most one waiting pop per
// core (blocking or try, any queue or one directed queue). Every cycle, from registers only: the
// eligible queues of each waiting core (mask, enabled, non-empty, affinity); a round-robin choice
// among the cores that have one; per core the lowest class present, then weighted round-robin
// inside the class (a pointer and a use count per class); one pop per cycle to dl_wq_store. A
// waiting pop not chosen is answered RETRY if withdrawn (blocking), ERROR if directed to a queue
// that is disabled, absent or excludes the core, EMPTY if a try-pop with nothing eligible;
// otherwise it waits, and a blocking one parks (park_o, registered).
// Latency: a pop request accepted at edge t is first decided in cycle t + 1; the chosen
// descriptor comes from the RAM in the cycle after its decision and leaves on desc_* then
// (POP_HI and POP_STATUS written at that edge); answers without a descriptor leave on ans_* in
// the decision cycle (POP_STATUS written at its edge).
module dl_wq_dispatch #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     NumQ     = Cfg.NumQueues,
  localparam int unsigned     NumCores = Cfg.NumCores,
  localparam int unsigned     NumCls   = Cfg.NumClasses,
  localparam int unsigned     QBits    = $clog2(NumQ),
  localparam int unsigned     CBits    = dl_wq_pkg::CoreIdxBits,
  localparam int unsigned     ClsBits  = dl_pkg::ClassBits
) (
  // clock and reset
  input  logic                                             clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                                             rst_ni,
  // verilator lint_on SYNCASYNCNET
  // pop request from the register decode (the requester is the block's own core)
  input  logic                                             pop_req_valid_i,
  input  dl_wq_pkg::pop_req_t                              pop_req_i,
  // queue configuration and state
  input  logic                [    NumQ-1:0]               en_i,
  input  logic                [    NumQ-1:0]               nonempty_i,
  input  logic                [    NumQ-1:0][ ClsBits-1:0] class_i,
  input  logic                [    NumQ-1:0][         7:0] weight_i,
  input  logic                [    NumQ-1:0][NumCores-1:0] affinity_i,
  // withdraw of a parked read (level) and park (register)
  input  logic                [NumCores-1:0]               withdraw_i,
  output logic                [NumCores-1:0]               park_o,
  output logic                [NumCores-1:0]               waiting_o,
  // pop to the store; descriptor data the cycle after
  output logic                                             pop_valid_o,
  output logic                [    NumQ-1:0]               pop_onehot_o,
  output logic                [   QBits-1:0]               pop_queue_o,
  input  logic                [        63:0]               rd_data_i,
  // answers: a descriptor (one per cycle), answers without a descriptor (any number)
  output logic                                             desc_valid_o,
  output logic                [   CBits-1:0]               desc_core_o,
  output logic                [        31:0]               desc_low_o,
  output logic                [NumCores-1:0]               ans_valid_o,
  output logic                [NumCores-1:0]               ans_err_o,
  // per-core pop registers
  output logic                [NumCores-1:0][        31:0] pop_hi_o,
  output logic                [NumCores-1:0][        31:0] pop_status_o
);

  import dl_wq_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_wq_dispatch: invalid configuration");
  end
  if ((NumQ < 2) || (NumQ > MaxQueues) || (NumCores > (1 << CBits))) begin : gen_size_check
    $fatal(1, "dl_wq_dispatch: 2 to 8 queues, at most 8 cores");
  end

  typedef logic [NumQ-1:0] qvec_t;
  typedef logic [2*NumQ-1:0] qdbl_t;

  // Inclusive prefix OR toward higher positions: y[i] = |x[i:0]. Log-depth networks.
  function automatic qvec_t prefix_or(qvec_t x);
    qvec_t y;
    y = x;
    for (int unsigned shift = 1; shift < NumQ; shift = shift * 2) begin
      y = y | (y << shift);
    end
    return y;
  endfunction

  function automatic qdbl_t prefix_or_dbl(qdbl_t x);
    qdbl_t y;
    y = x;
    for (int unsigned shift = 1; shift < 2 * NumQ; shift = shift * 2) begin
      y = y | (y << shift);
    end
    return y;
  endfunction

  // First set bit of cand at or after the pointer (at_or_after, a thermometer), circularly.
  function automatic qvec_t first_from(qvec_t cand, qvec_t at_or_after);
    qdbl_t search;
    qdbl_t thermo;
    qdbl_t first;
    search = {cand, cand & at_or_after};
    thermo = prefix_or_dbl(search);
    first  = thermo & ~(thermo << 1);
    return first[NumQ-1:0] | first[2*NumQ-1:NumQ];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Waiting pops
  // ---------------------------------------------------------------------------------------------

  logic [NumCores-1:0] wait_q;
  logic [NumCores-1:0] try_q;
  logic [NumCores-1:0] directed_q;
  logic [NumCores-1:0][QueueIdxBits-1:0] dir_queue_q;
  qvec_t [NumCores-1:0] mask_q;
  logic [NumCores-1:0] park_q;
  // Withdraw was high when the pop was accepted: its first decision answers RETRY if it takes
  // no descriptor, even if withdraw has fallen since.
  logic [NumCores-1:0] accept_withdraw_q;

  // ---------------------------------------------------------------------------------------------
  // Eligible queues and the core choice
  // ---------------------------------------------------------------------------------------------

  qvec_t [NumCores-1:0] eligible;
  logic [NumCores-1:0] has_eligible;
  logic [NumCores-1:0] dir_bad;  // directed queue disabled, absent or excluding the core
  logic [NumCores-1:0] core_gnt;
  qvec_t [NumCls-1:0] class_mask;  // queues of class k

  always_comb begin : proc_eligible
    for (int unsigned k = 0; k < NumCls; k++) begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        class_mask[k][q] = (class_i[q] == ClsBits'(k));
      end
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      qvec_t allowed;
      for (int unsigned q = 0; q < NumQ; q++) begin
        allowed[q] = mask_q[c][q] && en_i[q] && affinity_i[q][c];
      end
      eligible[c]     = wait_q[c] ? (allowed & nonempty_i) : '0;
      has_eligible[c] = |eligible[c];
      // Queue numbers past NumQ are in the mask's upper bits and never allowed.
      dir_bad[c]      = directed_q[c] && !(|allowed);
    end
  end

  logic [$clog2(NumCores)-1:0] core_gnt_idx;
  logic                        core_gnt_valid;

  dl_rr_arb #(
    .NumReq   (NumCores),
    .LockGrant(1'b0)
  ) u_core_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (has_eligible),
    .ready_i  (1'b1),
    .gnt_o    (core_gnt),
    .gnt_idx_o(core_gnt_idx),
    .valid_o  (core_gnt_valid)
  );

  // ---------------------------------------------------------------------------------------------
  // Queue choice per core, in parallel: lowest class present, then weighted round-robin
  // ---------------------------------------------------------------------------------------------

  qvec_t [NumCls-1:0] wrr_from_q;  // per class: thermometer of queues at or after the pointer
  logic [NumCls-1:0][7:0] wrr_used_q;  // pops given to the pointer's queue in its turn

  qvec_t [NumCores-1:0] core_pick;  // queue chosen for core c (if it is chosen)
  logic [NumCores-1:0][NumCls-1:0] core_class;  // class of that queue, one-hot

  always_comb begin : proc_queue_pick
    for (int unsigned c = 0; c < NumCores; c++) begin
      logic [NumCls-1:0] present;
      logic [NumCls-1:0] higher;  // a lower class number is present
      present = '0;
      for (int unsigned k = 0; k < NumCls; k++) begin
        present[k] = |(eligible[c] & class_mask[k]);
      end
      higher = '0;
      for (int unsigned k = 1; k < NumCls; k++) begin
        higher[k] = higher[k-1] || present[k-1];
      end
      core_class[c] = present & ~higher;
      core_pick[c]  = '0;
      for (int unsigned k = 0; k < NumCls; k++) begin
        core_pick[c] |= core_class[c][k] ? first_from(eligible[c] & class_mask[k], wrr_from_q[k]) :
          '0;
      end
    end
  end

  qvec_t              pop_pick;
  logic  [NumCls-1:0] pop_class;

  always_comb begin : proc_pop_select
    pop_pick  = '0;
    pop_class = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      pop_pick |= core_gnt[c] ? core_pick[c] : '0;
      pop_class |= core_gnt[c] ? core_class[c] : '0;
    end
  end

  dl_onehot_to_bin #(
    .Width(NumQ)
  ) u_pop_bin (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .onehot_i(pop_pick),
    .bin_o   (pop_queue_o)
  );

  assign pop_valid_o  = core_gnt_valid;
  assign pop_onehot_o = pop_pick;

  // ---------------------------------------------------------------------------------------------
  // Weighted round-robin state per class. Precomputed from registers per queue: whether a pop
  // of it ends its turn when it is at the pointer (use count + 1 reaches its weight) or when it
  // is not (weight 1). The pop selects one of them.
  // ---------------------------------------------------------------------------------------------

  qvec_t turn_end_at_ptr;
  qvec_t turn_end_new;
  qvec_t pop_above;  // thermometer of the queues after the popped one
  qvec_t pop_from;  // thermometer of the popped queue and those after it

  always_comb begin : proc_turn_end
    for (int unsigned q = 0; q < NumQ; q++) begin
      logic [7:0] weight_eff;
      logic [7:0] used;
      weight_eff = (weight_i[q] == 8'd0) ? 8'd1 : weight_i[q];
      used       = '0;
      for (int unsigned k = 0; k < NumCls; k++) begin
        used |= class_mask[k][q] ? wrr_used_q[k] : '0;
      end
      turn_end_at_ptr[q] = ({1'b0, used} + 9'd1) >= {1'b0, weight_eff};
      turn_end_new[q]    = (weight_eff == 8'd1);
    end
  end

  assign pop_from  = prefix_or(pop_pick);
  assign pop_above = prefix_or(pop_pick << 1);

  qvec_t [NumCls-1:0]      wrr_from_d;
  logic  [NumCls-1:0][7:0] wrr_used_d;

  always_comb begin : proc_wrr_next
    for (int unsigned k = 0; k < NumCls; k++) begin
      logic  at_ptr;
      logic  turn_end;
      qvec_t ptr_onehot;
      ptr_onehot    = wrr_from_q[k] & ~(wrr_from_q[k] << 1);
      at_ptr        = |(pop_pick & ptr_onehot);
      turn_end      = at_ptr ? |(pop_pick & turn_end_at_ptr) : |(pop_pick & turn_end_new);
      wrr_from_d[k] = wrr_from_q[k];
      wrr_used_d[k] = wrr_used_q[k];
      if (core_gnt_valid && pop_class[k]) begin
        if (turn_end) begin
          // Past the last queue the pointer wraps to queue 0 (all positions at or after it).
          wrr_from_d[k] = (pop_above == '0) ? '1 : pop_above;
          wrr_used_d[k] = '0;
        end else begin
          wrr_from_d[k] = pop_from;
          wrr_used_d[k] = at_ptr ? (wrr_used_q[k] + 8'd1) : 8'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wrr
    if (!rst_ni) begin
      wrr_from_q <= '1;
      wrr_used_q <= '0;
    end else begin
      wrr_from_q <= wrr_from_d;
      wrr_used_q <= wrr_used_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Answers without a descriptor, waiting and park
  // ---------------------------------------------------------------------------------------------

  logic [NumCores-1:0] not_chosen;
  logic [NumCores-1:0] ans_retry;
  logic [NumCores-1:0] ans_error;
  logic [NumCores-1:0] ans_empty;
  logic [NumCores-1:0] stays;
  logic [NumCores-1:0] new_req;

  assign not_chosen  = wait_q & ~core_gnt;
  assign ans_retry   = not_chosen & ~try_q & (withdraw_i | accept_withdraw_q);
  assign ans_error   = not_chosen & ~ans_retry & dir_bad;
  assign ans_empty   = not_chosen & ~ans_retry & ~ans_error & try_q & ~has_eligible;
  assign stays       = not_chosen & ~ans_retry & ~ans_error & ~ans_empty;

  assign ans_valid_o = ans_retry | ans_error | ans_empty;
  assign ans_err_o   = ans_error;

  always_comb begin : proc_new_req
    for (int unsigned c = 0; c < NumCores; c++) begin
      new_req[c] = pop_req_valid_i && (pop_req_i.core == CBits'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wait_state
    if (!rst_ni) begin
      wait_q            <= '0;
      park_q            <= '0;
      accept_withdraw_q <= '0;
    end else begin
      wait_q            <= stays | new_req;
      park_q            <= stays & ~try_q;
      accept_withdraw_q <= new_req & withdraw_i;
    end
  end

  always_ff @(posedge clk_i) begin : proc_wait_data
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (new_req[c]) begin
        try_q[c]       <= pop_req_i.try_pop;
        directed_q[c]  <= pop_req_i.directed;
        dir_queue_q[c] <= pop_req_i.dir_queue;
        mask_q[c]      <= pop_req_i.mask[NumQ-1:0];
      end
    end
  end

  assign park_o    = park_q;
  assign waiting_o = wait_q;

  // ---------------------------------------------------------------------------------------------
  // Descriptor stage: the RAM data of the pop decided in the previous cycle
  // ---------------------------------------------------------------------------------------------

  logic             desc_valid_q;
  logic [CBits-1:0] desc_core_q;
  logic [QBits-1:0] desc_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_desc_valid
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
    end else begin
      desc_valid_q <= core_gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin : proc_desc_data
    if (core_gnt_valid) begin
      desc_core_q  <= CBits'(core_gnt_idx);
      desc_queue_q <= pop_queue_o;
    end
  end

  assign desc_valid_o = desc_valid_q;
  assign desc_core_o  = desc_core_q;
  assign desc_low_o   = rd_data_i[31:0];

  // ---------------------------------------------------------------------------------------------
  // Per-core pop registers: POP_HI and POP_STATUS
  // ---------------------------------------------------------------------------------------------

  logic        [NumCores-1:0][31:0] pop_hi_q;
  pop_result_e [NumCores-1:0]       result_q;
  logic        [NumCores-1:0][ 2:0] status_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_pop_regs
    if (!rst_ni) begin
      pop_hi_q       <= '0;
      result_q       <= {NumCores{PopNone}};
      status_queue_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (desc_valid_q && (desc_core_q == CBits'(c))) begin
          pop_hi_q[c]       <= rd_data_i[63:32];
          result_q[c]       <= PopDesc;
          status_queue_q[c] <= 3'(desc_queue_q);
        end else if (ans_retry[c]) begin
          result_q[c] <= PopRetry;
        end else if (ans_error[c]) begin
          result_q[c]       <= PopError;
          status_queue_q[c] <= dir_queue_q[c];
        end else if (ans_empty[c]) begin
          result_q[c] <= PopEmpty;
        end
      end
    end
  end

  always_comb begin : proc_pop_status
    for (int unsigned c = 0; c < NumCores; c++) begin
      pop_hi_o[c]                           = pop_hi_q[c];
      pop_status_o[c]                       = '0;
      pop_status_o[c][2:0]                  = result_q[c];
      pop_status_o[c][PopStatusQueueLsb+:3] = status_queue_q[c];
    end
  end

  // The class of a queue above NumCls - 1 never occurs (the register decode clamps it).
  logic unused_req_mask;
  if (NumQ < MaxQueues) begin : gen_unused_mask
    assign unused_req_mask = ^pop_req_i.mask[MaxQueues-1:NumQ];
  end else begin : gen_full_mask
    assign unused_req_mask = 1'b0;
  end

`ifndef SYNTHESIS

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(core_gnt))
  else $error("dl_wq_dispatch: core choice not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) core_gnt_valid |-> $onehot(pop_pick))
  else $error("dl_wq_dispatch: a chosen core without exactly one queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_gnt_valid |-> |(pop_pick & en_i & nonempty_i))
  else $error("dl_wq_dispatch: pop from a disabled or empty queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (new_req & wait_q) == '0)
  else $error("dl_wq_dispatch: second pop of a core while one waits");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_req_valid_i |-> (pop_req_i.core < CBits'(NumCores)))
  else $error("dl_wq_dispatch: pop request from a requester that is not a core");

  for (genvar c = 0; c < NumCores; c++) begin : gen_core_assert
    qvec_t affinity_col;
    for (genvar q = 0; q < NumQ; q++) begin : gen_col
      assign affinity_col[q] = affinity_i[q][c];
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     core_gnt[c] |-> |(pop_pick & affinity_col))
    else $error("dl_wq_dispatch: core %0d popped a queue outside its affinity", c);

    // Park falls at least one edge before the answer: answers come from waiting pops whose
    // park was cleared by the decision that answers them.
    assert property (@(posedge clk_i) disable iff (!rst_ni) park_q[c] |-> wait_q[c])
    else $error("dl_wq_dispatch: core %0d parked without a waiting pop", c);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    ans_valid_o & core_gnt
  ) && ((ans_valid_o & core_gnt) == '0))
  else $error("dl_wq_dispatch: a core answered and chosen in one cycle");

`endif

endmodule
