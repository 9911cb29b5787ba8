// dl_wq_store: the queues of the work-queue dispatcher. Per queue a head, a tail and an
// occupancy over one descriptor RAM (dl_ram_1r1w, word q * QueueDepth + index, 64 bits): a push
// is stored at the tail when its queue exists, is enabled and is not full at the start of the
// cycle, else dropped (DROPPED counts; a full enabled queue also sets OVERFLOW); a pop (chosen by
// the dispatcher from nonempty_o) reads the head. A flush moves the head to the tail. Counters
// of stored, popped and dropped descriptors; watermark crossings, event pulses and the host
// interrupt from the occupancy before and after each edge.
// Push: push_ready_o is 1; push_rsp_valid_o / push_rsp_err_o one cycle after every push.
// Pop: the RAM is read at the edge of pop_valid_i; rd_data_o is valid in the next cycle.
// nonempty_o, occupancy and flags are registers updated at the edge of the push or pop;
// event_o, the sticky HIGH / LOW flags and irq_host_o follow one edge later.
module dl_wq_store #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  parameter  type             push_t   = dl_pkg::dl_wq_push_t,
  localparam int unsigned     NumQ     = Cfg.NumQueues,
  localparam int unsigned     Depth    = Cfg.QueueDepth,
  localparam int unsigned     QBits    = $clog2(NumQ),
  localparam int unsigned     IdxBits  = $clog2(Depth),
  localparam int unsigned     OccBits  = $clog2(Depth + 1),
  localparam int unsigned     MarkBits = dl_wq_pkg::MarkBits
) (
  // clock and reset
  input  logic                            clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                            rst_ni,
  // verilator lint_on SYNCASYNCNET
  // push port (from the slave port)
  input  logic                            push_valid_i,
  input  push_t                           push_i,
  output logic                            push_ready_o,
  output logic                            push_rsp_valid_o,
  output logic                            push_rsp_err_o,
  // pop from the dispatcher: queue one-hot and index, RAM data the cycle after
  input  logic                            pop_valid_i,
  input  logic  [ NumQ-1:0]               pop_onehot_i,
  input  logic  [QBits-1:0]               pop_queue_i,
  output logic  [     63:0]               rd_data_o,
  // configuration and control (register decode)
  input  logic  [ NumQ-1:0]               en_i,
  input  logic  [ NumQ-1:0][MarkBits-1:0] high_i,
  input  logic  [ NumQ-1:0][MarkBits-1:0] low_i,
  input  logic  [ NumQ-1:0]               high_ie_i,
  input  logic  [ NumQ-1:0]               low_ie_i,
  input  logic  [ NumQ-1:0]               flush_i,
  input  logic  [ NumQ-1:0]               clear_cnt_i,
  input  logic  [ NumQ-1:0]               clr_overflow_i,
  input  logic  [ NumQ-1:0]               clr_high_i,
  input  logic  [ NumQ-1:0]               clr_low_i,
  // state for the dispatcher and the register reads
  output logic  [ NumQ-1:0]               nonempty_o,
  output logic  [ NumQ-1:0][ OccBits-1:0] occ_o,
  output logic  [ NumQ-1:0]               full_o,
  output logic  [ NumQ-1:0]               overflow_o,
  output logic  [ NumQ-1:0]               high_flag_o,
  output logic  [ NumQ-1:0]               low_flag_o,
  output logic  [ NumQ-1:0]               irq_queue_o,
  output logic  [ NumQ-1:0][        31:0] pushed_o,
  output logic  [ NumQ-1:0][        31:0] popped_o,
  output logic  [ NumQ-1:0][        31:0] dropped_o,
  // event lines and host interrupt
  output logic  [ NumQ-1:0]               event_o,
  output logic                            irq_host_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_wq_store: invalid configuration");
  end
  if ((NumQ < 2) || (Depth < 2) || (Depth > 32768)) begin : gen_size_check
    $fatal(1, "dl_wq_store: 2 to 8 queues of 2 to 32768 descriptors");
  end

  localparam logic [OccBits-1:0] FullOcc = OccBits'(Depth);

  // ---------------------------------------------------------------------------------------------
  // Push decision: from the registered occupancy and enable, before this cycle's pop
  // ---------------------------------------------------------------------------------------------

  logic [NumQ-1:0]              occ_full;
  logic [NumQ-1:0]              push_hit;  // push addressed to queue q this cycle
  logic [NumQ-1:0]              push_store;  // push stored in queue q
  logic [NumQ-1:0]              push_drop;
  logic [NumQ-1:0]              push_overflow;
  logic                         push_any_store;

  logic [NumQ-1:0][IdxBits-1:0] head_q;
  logic [NumQ-1:0][IdxBits-1:0] tail_q;
  logic [NumQ-1:0][OccBits-1:0] occ_q;

  assign push_ready_o = 1'b1;

  always_comb begin : proc_push_decode
    for (int unsigned q = 0; q < NumQ; q++) begin
      occ_full[q]      = (occ_q[q] == FullOcc);
      push_hit[q]      = push_valid_i && (push_i.queue_idx == 3'(q));
      push_store[q]    = push_hit[q] && en_i[q] && !occ_full[q];
      push_drop[q]     = push_hit[q] && !push_store[q];
      push_overflow[q] = push_hit[q] && en_i[q] && occ_full[q];
    end
  end

  assign push_any_store = |push_store;

  logic push_rsp_valid_q;
  logic push_rsp_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_push_rsp
    if (!rst_ni) begin
      push_rsp_valid_q <= 1'b0;
      push_rsp_err_q   <= 1'b0;
    end else begin
      push_rsp_valid_q <= push_valid_i;
      push_rsp_err_q   <= push_valid_i && !push_any_store;
    end
  end

  assign push_rsp_valid_o = push_rsp_valid_q;
  assign push_rsp_err_o   = push_rsp_err_q;

  // ---------------------------------------------------------------------------------------------
  // Descriptor RAM: the push writes its queue's tail, the pop reads the chosen queue's head.
  // They meet on one word only when the queue is empty (no pop) or full (no push).
  // ---------------------------------------------------------------------------------------------

  logic [  QBits-1:0] push_queue;
  logic [IdxBits-1:0] push_tail;
  logic [IdxBits-1:0] pop_head;

  assign push_queue = push_i.queue_idx[QBits-1:0];

  always_comb begin : proc_ram_addr
    push_tail = '0;
    pop_head  = '0;
    for (int unsigned q = 0; q < NumQ; q++) begin
      push_tail |= push_hit[q] ? tail_q[q] : '0;
      pop_head |= pop_onehot_i[q] ? head_q[q] : '0;
    end
  end

  dl_ram_1r1w #(
    .Words(NumQ * Depth),
    .Width(64)
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .wr_en_i  (push_any_store),
    .wr_addr_i({push_queue, push_tail}),
    .wr_data_i(push_i.data),
    .rd_en_i  (pop_valid_i),
    .rd_addr_i({pop_queue_i, pop_head}),
    .rd_data_o(rd_data_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Queue state: head, tail, occupancy, non-empty flag
  // ---------------------------------------------------------------------------------------------

  logic [NumQ-1:0]              pop_q;  // queue q popped this cycle
  logic [NumQ-1:0][OccBits-1:0] occ_d;
  logic [NumQ-1:0]              nonempty_d;
  logic [NumQ-1:0]              occ_ge2;
  logic [NumQ-1:0]              nonempty_q;

  assign pop_q = pop_valid_i ? pop_onehot_i : '0;

  // The pop decision is the late input: the next flag selects among values precomputed from
  // the registered occupancy.
  always_comb begin : proc_occ_next
    for (int unsigned q = 0; q < NumQ; q++) begin
      occ_ge2[q] = (occ_q[q] >= OccBits'(2));
      if (flush_i[q]) begin
        occ_d[q]      = OccBits'(push_store[q]);
        nonempty_d[q] = push_store[q];
      end else begin
        case ({
          push_store[q], pop_q[q]
        })
          2'b10:   occ_d[q] = occ_q[q] + OccBits'(1);
          2'b01:   occ_d[q] = occ_q[q] - OccBits'(1);
          default: occ_d[q] = occ_q[q];
        endcase
        nonempty_d[q] = occ_ge2[q] || push_store[q] || (nonempty_q[q] && !pop_q[q]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_queue_state
    if (!rst_ni) begin
      head_q     <= '0;
      tail_q     <= '0;
      occ_q      <= '0;
      nonempty_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        // A flush discards from the head side: the head moves to the old tail, and a push of
        // the same cycle lands at that tail (occupancy 1).
        if (flush_i[q]) begin
          head_q[q] <= tail_q[q];
        end else if (pop_q[q]) begin
          head_q[q] <= head_q[q] + IdxBits'(1);
        end
        if (push_store[q]) begin
          tail_q[q] <= tail_q[q] + IdxBits'(1);
        end
        occ_q[q]      <= occ_d[q];
        nonempty_q[q] <= nonempty_d[q];
      end
    end
  end

  assign nonempty_o = nonempty_q;
  assign occ_o      = occ_q;
  assign full_o     = occ_full;

  // ---------------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------------

  logic [NumQ-1:0][31:0] pushed_q;
  logic [NumQ-1:0][31:0] popped_q;
  logic [NumQ-1:0][31:0] dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_counters
    if (!rst_ni) begin
      pushed_q  <= '0;
      popped_q  <= '0;
      dropped_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        if (clear_cnt_i[q]) begin
          pushed_q[q]  <= '0;
          popped_q[q]  <= '0;
          dropped_q[q] <= '0;
        end else begin
          if (push_store[q]) pushed_q[q] <= pushed_q[q] + 32'd1;
          if (pop_q[q]) popped_q[q] <= popped_q[q] + 32'd1;
          if (push_drop[q]) dropped_q[q] <= dropped_q[q] + 32'd1;
        end
      end
    end
  end

  assign pushed_o  = pushed_q;
  assign popped_o  = popped_q;
  assign dropped_o = dropped_q;

  // ---------------------------------------------------------------------------------------------
  // Watermarks, events, overflow, host interrupt: one edge after the occupancy change
  // ---------------------------------------------------------------------------------------------

  logic [NumQ-1:0][OccBits-1:0] occ_prev_q;
  logic [NumQ-1:0]              high_cross;
  logic [NumQ-1:0]              low_cross;
  logic [NumQ-1:0]              became_nonempty;
  logic [NumQ-1:0]              overflow_q;
  logic [NumQ-1:0]              high_flag_q;
  logic [NumQ-1:0]              low_flag_q;
  logic [NumQ-1:0]              event_q;
  logic                         irq_q;

  always_comb begin : proc_crossings
    for (int unsigned q = 0; q < NumQ; q++) begin
      high_cross[q] = (MarkBits'(occ_prev_q[q]) < high_i[q]) && (MarkBits'(occ_q[q]) >= high_i[q]);
      low_cross[q] = (MarkBits'(occ_prev_q[q]) > low_i[q]) && (MarkBits'(occ_q[q]) <= low_i[q]);
      became_nonempty[q] = (occ_prev_q[q] == '0) && (occ_q[q] != '0);
      irq_queue_o[q] = overflow_q[q] || (high_flag_q[q] && high_ie_i[q])
                    || (low_flag_q[q] && low_ie_i[q]);
    end
  end

  // A flag set and its clear in the same cycle: the set wins (the new crossing is kept).
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_flags
    if (!rst_ni) begin
      occ_prev_q  <= '0;
      overflow_q  <= '0;
      high_flag_q <= '0;
      low_flag_q  <= '0;
      event_q     <= '0;
      irq_q       <= 1'b0;
    end else begin
      occ_prev_q  <= occ_q;
      overflow_q  <= (overflow_q & ~clr_overflow_i) | push_overflow;
      high_flag_q <= (high_flag_q & ~clr_high_i) | high_cross;
      low_flag_q  <= (low_flag_q & ~clr_low_i) | low_cross;
      event_q     <= became_nonempty | high_cross;
      irq_q       <= |irq_queue_o;
    end
  end

  assign overflow_o  = overflow_q;
  assign high_flag_o = high_flag_q;
  assign low_flag_o  = low_flag_q;
  assign event_o     = event_q;
  assign irq_host_o  = irq_q;

  // The push's queue index is 3 bits wide; queues past NumQ have no state.
  if (QBits < 3) begin : gen_unused_queue_bits
    logic unused_queue_bits;
    assign unused_queue_bits = ^push_i.queue_idx[2:QBits];
  end

`ifndef SYNTHESIS
  for (genvar q = 0; q < NumQ; q++) begin : gen_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) occ_q[q] <= FullOcc)
    else $error("dl_wq_store: occupancy of queue %0d above the depth", q);

    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_q[q] |-> nonempty_q[q])
    else $error("dl_wq_store: pop from empty queue %0d", q);

    assert property (@(posedge clk_i) disable iff (!rst_ni) nonempty_q[q] == (occ_q[q] != '0))
    else $error("dl_wq_store: non-empty flag of queue %0d disagrees with the occupancy", q);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (tail_q[q] - head_q[q]) == IdxBits'(occ_q[q]))
    else $error("dl_wq_store: head, tail and occupancy of queue %0d disagree", q);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_onehot_i))
  else $error("dl_wq_store: pop select not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_valid_i |-> (pop_onehot_i == (NumQ'(1) << pop_queue_i)))
  else $error("dl_wq_store: pop index and one-hot select disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(push_store))
  else $error("dl_wq_store: one push stored in two queues");
`endif

endmodule
