// dl_hmr_regs: register target of the redundancy unit (page PageHmr).
// Mode registers per pair and per triple: a write with byte 0 enabled is a mode request for group
// slot k. It is rejected (REJECTED set, reject_valid_o logs FaultModeReject) when it enables a
// group one of whose cores is in an active group, or a pending entry, of the other kind, or when
// it enables an inactive started group and the requester is not the main core; otherwise it is
// passed to the slot's split-lock state machine (mode_req_o), which decides it. EN reads the
// last accepted request; ACTIVE, SL_STATE, ABORTED, HELD and OUTVOTED come from the unit.
// Per-ID stack-pointer registers SP[i]: a write by core slot i to SP[i] pulses sp_write_o[i]
// (and sp_write_zero_o[i] when the new value is 0). Fault-log head, stamp, pop, status and
// overflow clear; fault-output clear; interrupt enables; identification, configuration, group
// and split status. Register map in the redundancy unit document.
// Register port: request valid/ready, response valid/ready. A request is accepted when no
// response is waiting (or the waiting one leaves this cycle); its response follows one cycle
// later. Writes take effect in the cycle after acceptance; pulses (mode_req_o, sp_write_o,
// log_pop_o, ...) are combinational in the acceptance cycle. Offsets outside the map answer err;
// writes to read-only registers are ignored.
module dl_hmr_regs #(
  parameter  dl_pkg::dl_cfg_t Cfg           = dl_pkg::DlCfgFlowOffload,
  parameter  type             req_t         = dl_pkg::dl_reg_req_t,
  parameter  type             rsp_t         = dl_pkg::dl_reg_rsp_t,
  parameter  int unsigned     FaultLogDepth = 8,
  localparam int unsigned     NumCores      = Cfg.NumCores,
  localparam int unsigned     NumPairs      = dl_pkg::dl_num_pairs(Cfg),
  localparam int unsigned     NumTriples    = dl_pkg::dl_num_triples(Cfg),
  localparam int unsigned     GroupSlots    = dl_pkg::dl_group_slots(Cfg),
  localparam int unsigned     CountBits     = $clog2(FaultLogDepth + 1)
) (
  // clock and reset
  input  logic                                           clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                                           rst_ni,
  // verilator lint_on SYNCASYNCNET
  // register target port
  input  logic                                           req_valid_i,
  output logic                                           req_ready_o,
  input  req_t                                           req_i,
  output logic                                           rsp_valid_o,
  input  logic                                           rsp_ready_i,
  output rsp_t                                           rsp_o,
  // mode requests, decided by the split-lock state machines
  output logic                     [GroupSlots-1:0]      mode_req_o,            // accepted
  output logic                                           mode_req_triple_o,     // TRIPLE_MODE
  output logic                                           mode_req_en_o,
  output logic                                           mode_req_main_o,       // src = slot
  output logic                                           reject_valid_o,
  output dl_hmr_pkg::fault_event_t                       reject_o,
  // group state (split-lock state machines and dl_hmr)
  input  logic                     [GroupSlots-1:0]      pair_active_i,
  input  logic                     [NumTriples-1:0]      triple_active_i,
  input  dl_hmr_pkg::sl_state_e    [GroupSlots-1:0]      sl_state_i,
  input  logic                     [GroupSlots-1:0]      sl_triple_i,           // kind of sl_state
  input  logic                     [GroupSlots-1:0]      aborted_pair_i,
  input  logic                     [NumTriples-1:0]      aborted_triple_i,
  input  logic                     [  NumCores-1:0]      core_grouped_i,
  input  logic                     [  NumCores-1:0]      core_helper_i,
  input  logic                     [  NumCores-1:0]      core_held_i,
  input  logic                     [  NumPairs-1:0]      pair_held_i,
  input  logic                     [NumTriples-1:0]      triple_held_i,
  input  logic                     [  NumPairs-1:0]      pair_started_i,        // a member started
  input  logic                     [NumTriples-1:0]      triple_started_i,      // a member started
  input  logic                     [NumTriples-1:0][2:0] triple_outvoted_i,
  input  logic                     [  NumCores-1:0]      saved_i,
  input  logic                     [  NumCores-1:0]      helper_irq_i,
  input  logic                     [  NumCores-1:0]      returning_i,
  // per-ID stack-pointer registers
  output logic                     [  NumCores-1:0]      sp_write_o,
  output logic                     [  NumCores-1:0]      sp_write_zero_o,
  // fault log
  input  logic                                           log_head_valid_i,
  input  dl_hmr_pkg::fault_entry_t                       log_head_i,
  input  logic                     [ CountBits-1:0]      log_count_i,
  input  logic                                           log_overflow_i,
  output logic                                           log_pop_o,
  output logic                                           log_overflow_clear_o,
  input  logic                     [GroupSlots-1:0]      fault_valid_i,
  input  dl_pkg::dl_fault_e        [GroupSlots-1:0]      fault_code_i,
  output logic                     [GroupSlots-1:0]      fault_out_clear_o,
  output logic                                           irq_en_fault_o,
  output logic                                           irq_en_log_o
);

  import dl_hmr_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_hmr_regs: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------------------------

  logic        accept;
  logic        do_write;
  logic        write_byte0;
  logic [11:0] word_offset;
  logic [31:0] wmask;

  assign do_write    = accept && req_i.we;
  assign write_byte0 = do_write && req_i.be[0];
  assign word_offset = {req_i.offset[11:2], 2'b00};

  // No register here blocks, and byte offsets inside a word select nothing.
  logic unused_req_bits;
  assign unused_req_bits = ^{req_i.try_only, req_i.offset[1:0]};

  always_comb begin : proc_wmask
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{req_i.be[b]}};
    end
  end

  logic [  NumPairs-1:0] hit_pair;
  logic [NumTriples-1:0] hit_triple;

  always_comb begin : proc_hit
    for (int k = 0; k < NumPairs; k++) begin
      hit_pair[k] = (word_offset == OffPairMode0 + 12'(4 * k));
    end
    for (int k = 0; k < NumTriples; k++) begin
      hit_triple[k] = (word_offset == OffTripleMode0 + 12'(4 * k));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Mode requests: overlap and started-group rejection
  // ---------------------------------------------------------------------------------------------

  logic [  NumPairs-1:0] pair_en_q;  // EN of the last accepted request
  logic [NumTriples-1:0] triple_en_q;
  logic [  NumPairs-1:0] pair_rej_q;
  logic [NumTriples-1:0] triple_rej_q;
  logic [  NumPairs-1:0] pair_pending;  // entry of pair k pending
  logic [NumTriples-1:0] triple_pending;
  logic [  NumCores-1:0] pair_busy;  // core is in an active pair or a pending pair entry
  logic [  NumCores-1:0] triple_busy;  // core is in an active triple or a pending triple entry
  logic [  NumPairs-1:0] pair_req;  // mode request this cycle
  logic [NumTriples-1:0] triple_req;
  logic [  NumPairs-1:0] pair_reject;
  logic [NumTriples-1:0] triple_reject;
  logic                  req_en;
  logic [GroupSlots-1:0] req_by_main;  // the request's requester is core slot k

  assign req_en = req_i.wdata[ModeEnBit];

  always_comb begin : proc_by_main
    for (int k = 0; k < GroupSlots; k++) req_by_main[k] = req_i.src == dl_pkg::RegSrcBits'(k);
  end

  always_comb begin : proc_pending
    for (int k = 0; k < NumPairs; k++) begin
      pair_pending[k] = (sl_state_i[k] == SlEntry) && !sl_triple_i[k];
    end
    for (int k = 0; k < NumTriples; k++) begin
      triple_pending[k] = (sl_state_i[k] == SlEntry) && sl_triple_i[k];
    end
  end

  for (genvar c = 0; c < NumCores; c++) begin : gen_busy
    localparam int unsigned TripleIdx = hmr_triple_of(Cfg, c);
    if (hmr_in_pair(Cfg, c)) begin : gen_in_pair
      localparam int unsigned PairIdx = hmr_pair_of(Cfg, c);
      assign pair_busy[c] = pair_active_i[PairIdx] || pair_pending[PairIdx];
    end else begin : gen_no_pair
      assign pair_busy[c] = 1'b0;
    end
    assign triple_busy[c] = triple_active_i[TripleIdx] || triple_pending[TripleIdx];
  end

  logic [  NumPairs-1:0] pair_overlap;  // enable overlapping an active or pending triple
  logic [NumTriples-1:0] triple_overlap;  // enable overlapping an active or pending pair
  logic [  NumPairs-1:0] pair_foreign;  // entry of a started pair not requested by its main core
  logic [NumTriples-1:0] triple_foreign;

  // Pairs only overlap triples and triples only overlap pairs. A started group is entered only
  // by its main core's own request (split-lock entry); any requester may ask for an exit.
  always_comb begin : proc_reject
    for (int k = 0; k < NumPairs; k++) begin
      pair_req[k] = write_byte0 && hit_pair[k];
      pair_overlap[k] = req_en && !pair_active_i[k] && !pair_pending[k] &&
        (triple_busy[dl_pkg::dl_pair_member(Cfg, k, 0)] ||
        triple_busy[dl_pkg::dl_pair_member(Cfg, k, 1)]);
      pair_foreign[k] = req_en && !pair_active_i[k] && !pair_pending[k] && pair_started_i[k]
                     && !req_by_main[k];
      pair_reject[k] = pair_req[k] && (pair_overlap[k] || pair_foreign[k]);
    end
    for (int k = 0; k < NumTriples; k++) begin
      triple_req[k] = write_byte0 && hit_triple[k];
      triple_overlap[k] = req_en && !triple_active_i[k] && !triple_pending[k] &&
        (pair_busy[dl_pkg::dl_triple_member(Cfg, k, 0)] || pair_busy[
        dl_pkg::dl_triple_member(Cfg, k, 1)] || pair_busy[dl_pkg::dl_triple_member(Cfg, k, 2)]);
      triple_foreign[k] = req_en && !triple_active_i[k] && !triple_pending[k]
                       && triple_started_i[k] && !req_by_main[k];
      triple_reject[k] = triple_req[k] && (triple_overlap[k] || triple_foreign[k]);
    end
  end

  // One request per cycle: the slot, the kind, EN and whether the main core asked.
  always_comb begin : proc_mode_req
    mode_req_o = '0;
    for (int k = 0; k < NumPairs; k++) begin
      if (pair_req[k] && !pair_reject[k]) mode_req_o[k] = 1'b1;
    end
    for (int k = 0; k < NumTriples; k++) begin
      if (triple_req[k] && !triple_reject[k]) mode_req_o[k] = 1'b1;
    end
  end

  assign mode_req_triple_o = |triple_req;
  assign mode_req_en_o     = req_en;
  assign mode_req_main_o   = |(mode_req_o & req_by_main);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_mode_regs
    if (!rst_ni) begin
      pair_en_q    <= '0;
      triple_en_q  <= '0;
      pair_rej_q   <= '0;
      triple_rej_q <= '0;
    end else begin
      for (int k = 0; k < NumPairs; k++) begin
        if (pair_req[k]) begin
          pair_rej_q[k] <= pair_reject[k];
          if (!pair_reject[k]) pair_en_q[k] <= req_en;
        end
      end
      for (int k = 0; k < NumTriples; k++) begin
        if (triple_req[k]) begin
          triple_rej_q[k] <= triple_reject[k];
          if (!triple_reject[k]) triple_en_q[k] <= req_en;
        end
      end
    end
  end

  // One request per cycle, so at most one rejection; its group slot is the main core's index.
  logic [dl_hmr_pkg::GroupIdxBits-1:0] reject_group;

  always_comb begin : proc_reject_event
    reject_group = '0;
    for (int k = 0; k < NumPairs; k++) begin
      if (pair_reject[k]) reject_group = dl_hmr_pkg::GroupIdxBits'(k);
    end
    for (int k = 0; k < NumTriples; k++) begin
      if (triple_reject[k]) reject_group = dl_hmr_pkg::GroupIdxBits'(k);
    end
  end

  assign reject_valid_o = |{pair_reject, triple_reject};
  assign reject_o.code = dl_pkg::FaultModeReject;
  assign reject_o.core = dl_hmr_pkg::CoreIdxBits'(reject_group);
  assign reject_o.group = reject_group;
  assign reject_o.multi = 1'b0;
  assign reject_o.members = 3'b000;

  // ---------------------------------------------------------------------------------------------
  // Per-ID stack-pointer registers
  // ---------------------------------------------------------------------------------------------

  logic [NumCores-1:0]       hit_sp;
  logic [NumCores-1:0][31:0] sp_q;
  logic [        31:0]       sp_new;  // the addressed register after this write

  always_comb begin : proc_hit_sp
    sp_new = '0;
    for (int i = 0; i < NumCores; i++) begin
      hit_sp[i] = (word_offset == OffSp0 + 12'(4 * i));
      if (hit_sp[i]) sp_new = (sp_q[i] & ~wmask) | (req_i.wdata & wmask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_sp
    if (!rst_ni) begin
      sp_q <= '0;
    end else begin
      for (int i = 0; i < NumCores; i++) begin
        if (do_write && hit_sp[i]) sp_q[i] <= sp_new;
      end
    end
  end

  // Only a core's write to the register of its own slot index marks it saved or returning.
  always_comb begin : proc_sp_write
    for (int i = 0; i < NumCores; i++) begin
      sp_write_o[i]      = do_write && hit_sp[i] && (req_i.src == dl_pkg::RegSrcBits'(i));
      sp_write_zero_o[i] = sp_write_o[i] && (sp_new == '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fault log, fault outputs and interrupt enables
  // ---------------------------------------------------------------------------------------------

  logic irq_en_fault_q;
  logic irq_en_log_q;

  assign log_pop_o = write_byte0 && (word_offset == OffFaultPop) && req_i.wdata[0];
  assign log_overflow_clear_o = write_byte0 && (word_offset == OffFaultStatus)
                             && req_i.wdata[FaultOverflowBit];
  assign fault_out_clear_o = (do_write && (word_offset == OffFaultOut))
                           ? GroupSlots'(req_i.wdata & wmask) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_irq_en
    if (!rst_ni) begin
      irq_en_fault_q <= 1'b0;
      irq_en_log_q   <= 1'b0;
    end else if (write_byte0 && (word_offset == OffIrqEnable)) begin
      irq_en_fault_q <= req_i.wdata[IrqEnFaultBit];
      irq_en_log_q   <= req_i.wdata[IrqEnLogBit];
    end
  end

  assign irq_en_fault_o = irq_en_fault_q;
  assign irq_en_log_o   = irq_en_log_q;

  // ---------------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------------

  logic [31:0] read_data;
  logic        read_ok;
  logic [31:0] config_word;
  logic [31:0] status_word;
  logic [31:0] fault_status_word;
  logic [31:0] head_word;
  logic [31:0] fault_code_word;
  logic [31:0] split_status_word;

  assign config_word = {11'h0, 5'(FaultLogDepth), 4'h0, 4'(NumTriples), 4'(NumPairs), 4'(NumCores)};
  assign status_word = {8'h0, 8'(core_held_i), 8'(core_helper_i), 8'(core_grouped_i)};
  assign split_status_word = {8'h0, 8'(returning_i), 8'(helper_irq_i), 8'(saved_i)};

  always_comb begin : proc_fault_words
    fault_status_word                   = '0;
    fault_status_word[FaultNotEmptyBit] = log_head_valid_i;
    fault_status_word[FaultOverflowBit] = log_overflow_i;
    fault_status_word[FaultCountLsb+:5] = 5'(log_count_i);
    head_word                           = '0;
    if (log_head_valid_i) begin
      head_word[HeadCodeLsb+:4]  = log_head_i.event_info.code;
      head_word[HeadCoreLsb+:3]  = 3'(log_head_i.event_info.core);
      head_word[HeadGroupLsb+:3] = 3'(log_head_i.event_info.group);
      head_word[HeadMultiBit]    = log_head_i.event_info.multi;
      head_word[HeadMembersLsb+:3] = log_head_i.event_info.members;
      head_word[HeadValidBit]    = 1'b1;
    end
    fault_code_word = '0;
    for (int g = 0; g < GroupSlots; g++) begin
      fault_code_word[4*g+:4] = fault_code_i[g];
    end
  end

  always_comb begin : proc_read
    read_ok   = 1'b1;
    read_data = '0;
    if (|hit_pair) begin
      for (int k = 0; k < NumPairs; k++) begin
        if (hit_pair[k]) begin
          read_data[ModeEnBit]       = pair_en_q[k];
          read_data[ModeActiveBit]   = pair_active_i[k];
          read_data[ModeRejectedBit] = pair_rej_q[k];
          read_data[ModeAbortedBit]  = aborted_pair_i[k];
          read_data[ModeStatusLsb]   = pair_held_i[k];
          if (!sl_triple_i[k]) read_data[ModeSlStateLsb+:2] = sl_state_i[k];
        end
      end
    end else if (|hit_triple) begin
      for (int k = 0; k < NumTriples; k++) begin
        if (hit_triple[k]) begin
          read_data[ModeEnBit]         = triple_en_q[k];
          read_data[ModeActiveBit]     = triple_active_i[k];
          read_data[ModeRejectedBit]   = triple_rej_q[k];
          read_data[ModeAbortedBit]    = aborted_triple_i[k];
          read_data[ModeStatusLsb+:3]  = triple_outvoted_i[k];
          read_data[ModeTripleHeldBit] = triple_held_i[k];
          if (sl_triple_i[k]) read_data[ModeSlStateLsb+:2] = sl_state_i[k];
        end
      end
    end else if (|hit_sp) begin
      for (int i = 0; i < NumCores; i++) begin
        if (hit_sp[i]) read_data = sp_q[i];
      end
    end else begin
      case (word_offset)
        OffId:          read_data = HmrIdValue;
        OffConfig:      read_data = config_word;
        OffGroupStatus: read_data = status_word;
        OffFaultStatus: read_data = fault_status_word;
        OffFaultHead:   read_data = head_word;
        OffFaultStamp:  read_data = log_head_valid_i ? log_head_i.stamp : '0;
        OffFaultPop:    read_data = '0;
        OffFaultOut:    read_data = 32'(fault_valid_i);
        OffFaultCode:   read_data = fault_code_word;
        OffIrqEnable:   read_data = 32'({irq_en_log_q, irq_en_fault_q});
        OffSplitStatus: read_data = split_status_word;
        default:        read_ok = 1'b0;
      endcase
    end
  end

  // One response register: the request is taken when no response waits or the waiting one is
  // taken; a write to a read-only register is ignored without an error (read_ok covers only
  // the offsets that exist).
  dl_reg_rsp #(
    .rsp_t(rsp_t)
  ) u_rsp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_we_i   (req_i.we),
    .req_src_i  (req_i.src),
    .req_ready_o(req_ready_o),
    .accept_o   (accept),
    .read_data_i(read_data),
    .read_ok_i  (read_ok),
    .rsp_valid_o(rsp_valid_o),
    .rsp_ready_i(rsp_ready_i),
    .rsp_o      (rsp_o)
  );

`ifndef SYNTHESIS
  // No pair is active or pending together with a triple that shares a core.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pair_busy & triple_busy) == '0)
  else $error("dl_hmr_regs: overlapping groups active or pending");
  // At most one mode request per cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({pair_req, triple_req}))
  else $error("dl_hmr_regs: more than one mode request in a cycle");
`endif

endmodule
