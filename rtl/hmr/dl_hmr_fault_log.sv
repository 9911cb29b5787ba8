// dl_hmr_fault_log: fault log, fault outputs and host interrupt of the redundancy unit. Sources 0
// .. GroupSlots-1 are the group slots, source GroupSlots the mode register (rejected requests),
// sources GroupSlots+1 .. 2 GroupSlots the recovery unit's group slots. The events pass a register
// stage (one cycle: the group events come from the members' late compare); each source then has
// a one-entry capture register, loaded with the event and the 32-bit stamp of the event's cycle;
// a round-robin arbiter moves one captured entry per cycle into a FIFO of Depth entries, offered
// only in a cycle where the FIFO has space. While the FIFO is full, entries wait in their capture
// registers; an event of a source whose capture register stays occupied is lost and sets the sticky
// overflow flag; the waiting entries then enter in arbiter order, not in time order (their stamps
// stay right). The head entry is read without side effect and removed by pop_i.
// fault_valid_o/fault_code_o per group slot: set from an event of the group slot's source or its
// recovery source in the cycle after it (the group source's code when both have one), first code
// kept until fault_out_clear_i (an event in the clearing cycle sets them again). irq_host_o is
// registered. Latency: event to fault output 1 cycle, to the FIFO head 3 cycles or more.
module dl_hmr_fault_log #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter  int unsigned     Depth      = 8,
  localparam int unsigned     GroupSlots = dl_pkg::dl_group_slots(Cfg),
  localparam int unsigned     NumSrc     = 2 * GroupSlots + 1,
  localparam int unsigned     CountBits  = $clog2(Depth + 1)
) (
  // clock and reset
  input  logic                                      clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                                      rst_ni,
  // verilator lint_on SYNCASYNCNET
  // events, one per source and cycle
  input  logic                     [    NumSrc-1:0] event_valid_i,
  input  dl_hmr_pkg::fault_event_t [    NumSrc-1:0] event_i,
  // software access
  input  logic                                      pop_i,
  input  logic                                      overflow_clear_i,
  input  logic                     [GroupSlots-1:0] fault_out_clear_i,
  input  logic                                      irq_en_fault_i,
  input  logic                                      irq_en_log_i,
  output logic                                      head_valid_o,
  output dl_hmr_pkg::fault_entry_t                  head_o,
  output logic                     [ CountBits-1:0] count_o,
  output logic                                      overflow_o,
  // fault outputs and host interrupt
  output logic                     [GroupSlots-1:0] fault_valid_o,
  output dl_pkg::dl_fault_e        [GroupSlots-1:0] fault_code_o,
  output logic                                      irq_host_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_hmr_fault_log: invalid configuration");
  end
  if (Depth < 2 || Depth > dl_hmr_pkg::MaxFaultLogDepth) begin : gen_depth_check
    $fatal(1, "dl_hmr_fault_log: Depth must be 2 to MaxFaultLogDepth");
  end

  localparam int unsigned SrcIdxBits = (NumSrc > 1) ? $clog2(NumSrc) : 1;

  // ---------------------------------------------------------------------------------------------
  // Cycle stamp
  // ---------------------------------------------------------------------------------------------

  logic [31:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cycle
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Event stage: the events of every source one cycle late, so that no capture register loads
  // from the compare of its own cycle; every source passes it, which keeps the sources' order.
  // ---------------------------------------------------------------------------------------------

  logic                     [NumSrc-1:0] stage_valid_q;
  dl_hmr_pkg::fault_event_t [NumSrc-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stage_valid
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= event_valid_i;
    end
  end

  for (genvar s = 0; s < NumSrc; s++) begin : gen_stage
    always_ff @(posedge clk_i) begin : proc_stage_data
      if (event_valid_i[s]) begin
        stage_q[s] <= event_i[s];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Capture registers and arbitration into the FIFO
  // ---------------------------------------------------------------------------------------------

  logic                     [    NumSrc-1:0] pend_valid_q;
  logic                     [    NumSrc-1:0] pend_valid_d;
  dl_hmr_pkg::fault_entry_t [    NumSrc-1:0] pend_q;
  logic                     [    NumSrc-1:0] pend_load;
  logic                     [    NumSrc-1:0] pend_lost;
  logic                     [    NumSrc-1:0] arb_gnt;
  logic                     [SrcIdxBits-1:0] arb_idx;
  logic                                      arb_valid;
  logic                                      push_ready;
  logic                     [    NumSrc-1:0] pushed;

  // Entries wait in their capture registers, not at the FIFO's input, so no grant is held: the
  // arbiter's choice moves into the FIFO in the cycle it is made.
  dl_rr_arb #(
    .NumReq   (NumSrc),
    .LockGrant(1'b0)
  ) u_arb (
    .clk_i,
    .rst_ni,
    .req_i    (pend_valid_q),
    .ready_i  (push_ready),
    .gnt_o    (arb_gnt),
    .gnt_idx_o(arb_idx),
    .valid_o  (arb_valid)
  );

  assign pushed = push_ready ? arb_gnt : '0;

  // A capture register takes a new event when it is empty or its entry moves to the FIFO now.
  always_comb begin : proc_pend_next
    for (int s = 0; s < NumSrc; s++) begin
      pend_load[s]    = stage_valid_q[s] && (!pend_valid_q[s] || pushed[s]);
      pend_lost[s]    = stage_valid_q[s] && pend_valid_q[s] && !pushed[s];
      pend_valid_d[s] = stage_valid_q[s] || (pend_valid_q[s] && !pushed[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_pend_valid
    if (!rst_ni) begin
      pend_valid_q <= '0;
    end else begin
      pend_valid_q <= pend_valid_d;
    end
  end

  for (genvar s = 0; s < NumSrc; s++) begin : gen_pend
    always_ff @(posedge clk_i) begin : proc_pend_data
      if (pend_load[s]) begin
        // the stamp of the event's cycle, one before this one
        pend_q[s].event_info <= stage_q[s];
        pend_q[s].stamp      <= cycle_q - 32'd1;
      end
    end
  end

  logic head_pop;
  logic [CountBits-1:0] usage;

  dl_fifo_sync #(
    .data_t     (dl_hmr_pkg::fault_entry_t),
    .Depth      (Depth),
    .FallThrough(1'b0)
  ) u_fifo (
    .clk_i,
    .rst_ni,
    .flush_i     (1'b0),
    .push_valid_i(arb_valid && push_ready),
    .push_ready_o(push_ready),
    .push_data_i (pend_q[arb_idx]),
    .pop_valid_o (head_valid_o),
    .pop_ready_i (head_pop),
    .pop_data_o  (head_o),
    .usage_o     (usage)
  );

  assign head_pop = pop_i && head_valid_o;
  assign count_o  = usage;

  logic overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_overflow
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= (overflow_q && !overflow_clear_i) || (|pend_lost);
    end
  end

  assign overflow_o = overflow_q;

  // ---------------------------------------------------------------------------------------------
  // Fault outputs per group slot and host interrupt
  // ---------------------------------------------------------------------------------------------

  logic              [GroupSlots-1:0] fault_event;
  dl_pkg::dl_fault_e [GroupSlots-1:0] fault_event_code;

  // The group source's code wins over the recovery source's in a cycle where both have one.
  always_comb begin : proc_fault_event
    for (int g = 0; g < GroupSlots; g++) begin
      fault_event[g]      = event_valid_i[g] || event_valid_i[GroupSlots+1+g];
      fault_event_code[g] = event_valid_i[g] ? event_i[g].code : event_i[GroupSlots+1+g].code;
    end
  end

  logic              [GroupSlots-1:0] fault_valid_q;
  dl_pkg::dl_fault_e [GroupSlots-1:0] fault_code_q;
  logic                               irq_host_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_fault_out
    if (!rst_ni) begin
      fault_valid_q <= '0;
      fault_code_q  <= {GroupSlots{dl_pkg::FaultNone}};
    end else begin
      for (int g = 0; g < GroupSlots; g++) begin
        if (fault_event[g] && (!fault_valid_q[g] || fault_out_clear_i[g])) begin
          fault_valid_q[g] <= 1'b1;
          fault_code_q[g]  <= fault_event_code[g];
        end else if (fault_out_clear_i[g]) begin
          fault_valid_q[g] <= 1'b0;
          fault_code_q[g]  <= dl_pkg::FaultNone;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_irq
    if (!rst_ni) begin
      irq_host_q <= 1'b0;
    end else begin
      irq_host_q <= (irq_en_fault_i && (|fault_valid_q)) || (irq_en_log_i && head_valid_o);
    end
  end

  assign fault_valid_o = fault_valid_q;
  assign fault_code_o  = fault_code_q;
  assign irq_host_o    = irq_host_q;

`ifndef SYNTHESIS
  // The arbiter grants only a captured entry, and at most one.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(arb_gnt))
  else $error("dl_hmr_fault_log: grant not one-hot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (arb_gnt & ~pend_valid_q) == '0)
  else $error("dl_hmr_fault_log: grant to an empty capture register");
  // Nothing is pushed into a full log, nothing popped from an empty one.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_valid && push_ready |-> usage < CountBits'(Depth))
  else $error("dl_hmr_fault_log: push into a full log");
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop |-> usage != '0)
  else $error("dl_hmr_fault_log: pop from an empty log");
`endif

endmodule
