// dl_wq_regs: register decode of the work-queue dispatcher (page PageWq and the alias
// sub-window AliasWqOffset). Holds the per-queue configuration (QCFG, QMARK) and decodes writes
// into control pulses (flush, counter clear, sticky-flag clears). A pop read of a pop block by
// the block's own core goes to the dispatcher as a pop request; every other access is answered
// here at acceptance (plain reads and writes; pop reads by another requester with the empty
// value and no side effect; offsets without a register with err).
// Every request is accepted in the cycle it is offered (the caller ties ready to 1); writes take
// effect at the edge of acceptance and pulses are combinational in that cycle. The answer goes
// to the answer buffer of its requester (dl_wq_rsp) at that edge.
// Register map in the work-queue dispatcher document.
module dl_wq_regs #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  parameter  type             req_t    = dl_pkg::dl_reg_req_t,
  localparam int unsigned     NumQ     = Cfg.NumQueues,
  localparam int unsigned     NumCores = Cfg.NumCores,
  localparam int unsigned     Depth    = Cfg.QueueDepth,
  localparam int unsigned     OccBits  = $clog2(Depth + 1),
  localparam int unsigned     ClsBits  = dl_pkg::ClassBits,
  localparam int unsigned     SrcBits  = dl_pkg::RegSrcBits,
  localparam int unsigned     MarkBits = dl_wq_pkg::MarkBits
) (
  // clock and reset
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  // register request (always accepted)
  input  logic                                             req_valid_i,
  input  req_t                                             req_i,
  input  logic                                             req_alias_i,
  // queue configuration
  output logic                [    NumQ-1:0]               en_o,
  output logic                [    NumQ-1:0][ ClsBits-1:0] class_o,
  output logic                [    NumQ-1:0][         7:0] weight_o,
  output logic                [    NumQ-1:0][NumCores-1:0] affinity_o,
  output logic                [    NumQ-1:0]               high_ie_o,
  output logic                [    NumQ-1:0]               low_ie_o,
  output logic                [    NumQ-1:0][MarkBits-1:0] high_o,
  output logic                [    NumQ-1:0][MarkBits-1:0] low_o,
  // control pulses, in the acceptance cycle
  output logic                [    NumQ-1:0]               flush_o,
  output logic                [    NumQ-1:0]               clear_cnt_o,
  output logic                [    NumQ-1:0]               clr_overflow_o,
  output logic                [    NumQ-1:0]               clr_high_o,
  output logic                [    NumQ-1:0]               clr_low_o,
  // state for the reads
  input  logic                [    NumQ-1:0][ OccBits-1:0] occ_i,
  input  logic                [    NumQ-1:0]               nonempty_i,
  input  logic                [    NumQ-1:0]               full_i,
  input  logic                [    NumQ-1:0]               overflow_i,
  input  logic                [    NumQ-1:0]               high_flag_i,
  input  logic                [    NumQ-1:0]               low_flag_i,
  input  logic                [    NumQ-1:0]               irq_queue_i,
  input  logic                [    NumQ-1:0][        31:0] pushed_i,
  input  logic                [    NumQ-1:0][        31:0] popped_i,
  input  logic                [    NumQ-1:0][        31:0] dropped_i,
  input  logic                [NumCores-1:0]               waiting_i,
  input  logic                [NumCores-1:0]               parked_i,
  input  logic                [NumCores-1:0][        31:0] pop_hi_i,
  input  logic                [NumCores-1:0][        31:0] pop_status_i,
  // pop request to the dispatcher
  output logic                                             pop_req_valid_o,
  output dl_wq_pkg::pop_req_t                              pop_req_o,
  // answer at acceptance
  output logic                                             imm_valid_o,
  output logic                [ SrcBits-1:0]               imm_src_o,
  output logic                [        31:0]               imm_rdata_o,
  output logic                                             imm_err_o
);

  import dl_wq_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_wq_regs: invalid configuration");
  end

  localparam int unsigned QIdxLsb = QueueStrideBits;  // queue index: offset[7:5]
  localparam logic [7:0] AffinityReset = 8'((1 << NumCores) - 1);
  localparam logic [MaxQueues-1:0] QueuePresent = MaxQueues'((1 << NumQ) - 1);

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------

  logic [11:0] word_offset;
  logic [31:0] wmask;
  logic        do_write;

  assign word_offset = {req_i.offset[11:2], 2'b00};
  assign do_write    = req_valid_i && req_i.we;

  always_comb begin : proc_wmask
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{req_i.be[b]}};
    end
  end

  // Pop block: through the alias sub-window (the crossbar cleared offset[11:10]) the requester's
  // own block at 0x000; on the page block c at 0x400 + 0x80 * c.
  logic                   in_pop_area;
  logic [CoreIdxBits-1:0] pop_block;
  logic [            6:0] pop_local;
  logic                   pop_block_ok;
  logic                   owner;

  always_comb begin : proc_pop_decode
    pop_local = word_offset[6:0];
    if (req_alias_i) begin
      in_pop_area  = 1'b1;
      pop_block    = req_i.src[CoreIdxBits-1:0];
      pop_block_ok = (word_offset[9:7] == 3'd0) && (req_i.src < SrcBits'(NumCores));
    end else begin
      in_pop_area  = (word_offset[11:10] == 2'b01);
      pop_block    = word_offset[9:7];
      pop_block_ok = in_pop_area && (word_offset[9:7] < 3'(NumCores));
    end
    owner = (req_i.src == SrcBits'(pop_block));
  end

  logic       is_pop;  // POP, TRYPOP, QPOP or QTRYPOP
  logic       is_try;
  logic       is_directed;
  logic [2:0] pop_queue;
  logic       pop_hi_hit;
  logic       pop_status_hit;

  always_comb begin : proc_pop_kind
    is_pop         = 1'b0;
    is_try         = req_i.try_only;
    is_directed    = 1'b0;
    pop_queue      = pop_local[4:2];
    pop_hi_hit     = pop_block_ok && (pop_local == PopOffHi);
    pop_status_hit = pop_block_ok && (pop_local == PopOffStatus);
    if (pop_block_ok) begin
      if (pop_local == PopOffPop) begin
        is_pop = 1'b1;
      end else if (pop_local == PopOffTryPop) begin
        is_pop = 1'b1;
        is_try = 1'b1;
      end else if (pop_local[6:5] == PopOffQPop[6:5]) begin
        is_pop      = 1'b1;
        is_directed = 1'b1;
      end else if (pop_local[6:5] == PopOffQTryPop[6:5]) begin
        is_pop      = 1'b1;
        is_directed = 1'b1;
        is_try      = 1'b1;
      end
    end
  end

  // Queue blocks 0x100 .. 0x1FF; page-level registers 0x000 .. 0x014.
  logic                    in_queue_area;
  logic [QueueIdxBits-1:0] qsel;
  logic [             2:0] qword;
  logic                    queue_ok;
  logic [        NumQ-1:0] qhit;

  assign in_queue_area = !req_alias_i && (word_offset[11:8] == 4'h1);
  assign qsel          = word_offset[QIdxLsb+:QueueIdxBits];
  assign qword         = word_offset[4:2];
  logic [NumQ-1:0] qsel_hit;

  always_comb begin : proc_qhit
    for (int unsigned q = 0; q < NumQ; q++) begin
      qsel_hit[q] = (qsel == 3'(q));
    end
  end

  assign queue_ok = in_queue_area && (|qsel_hit) && (qword <= QWordCtrl);
  assign qhit     = queue_ok ? qsel_hit : '0;

  logic page_reg;  // a page-level register
  assign page_reg = !req_alias_i && (word_offset <= OffWaiting);

  // ---------------------------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------------------------

  logic [   NumQ-1:0]               en_q;
  logic [   NumQ-1:0][ ClsBits-1:0] class_q;
  logic [   NumQ-1:0][         7:0] weight_q;
  logic [   NumQ-1:0][NumCores-1:0] affinity_q;
  logic [   NumQ-1:0]               high_ie_q;
  logic [   NumQ-1:0]               low_ie_q;
  logic [   NumQ-1:0][        31:0] mark_q;
  logic [ClsBits-1:0]               wclass;

  // A class of NumClasses or more is stored as the lowest class that exists.
  if (Cfg.NumClasses < (1 << ClsBits)) begin : gen_class_clamp
    always_comb begin : proc_wclass
      wclass = req_i.wdata[CfgClassLsb+:ClsBits];
      if (wclass >= ClsBits'(Cfg.NumClasses)) begin
        wclass = ClsBits'(Cfg.NumClasses - 1);
      end
    end
  end else begin : gen_class_all
    assign wclass = req_i.wdata[CfgClassLsb+:ClsBits];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cfg
    if (!rst_ni) begin
      en_q       <= '0;
      class_q    <= {NumQ{ClsBits'(1)}};
      weight_q   <= {NumQ{8'd1}};
      affinity_q <= {NumQ{NumCores'(AffinityReset)}};
      high_ie_q  <= '0;
      low_ie_q   <= '0;
      mark_q     <= {NumQ{32'(Depth)}};
    end else if (do_write) begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        if (qhit[q] && (qword == QWordCfg)) begin
          if (req_i.be[0]) begin
            en_q[q]    <= req_i.wdata[CfgEnBit];
            class_q[q] <= wclass;
          end
          if (req_i.be[1]) weight_q[q] <= req_i.wdata[CfgWeightLsb+:8];
          if (req_i.be[2]) affinity_q[q] <= req_i.wdata[CfgAffinityLsb+:NumCores];
          if (req_i.be[3]) begin
            high_ie_q[q] <= req_i.wdata[CfgHighIeBit];
            low_ie_q[q]  <= req_i.wdata[CfgLowIeBit];
          end
        end
        if (qhit[q] && (qword == QWordMark)) begin
          mark_q[q] <= (mark_q[q] & ~wmask) | (req_i.wdata & wmask);
        end
      end
    end
  end

  always_comb begin : proc_cfg_out
    for (int unsigned q = 0; q < NumQ; q++) begin
      high_o[q] = mark_q[q][MarkHighLsb+:MarkBits];
      low_o[q]  = mark_q[q][MarkLowLsb+:MarkBits];
    end
  end

  assign en_o       = en_q;
  assign class_o    = class_q;
  assign weight_o   = weight_q;
  assign affinity_o = affinity_q;
  assign high_ie_o  = high_ie_q;
  assign low_ie_o   = low_ie_q;

  // ---------------------------------------------------------------------------------------------
  // Control pulses
  // ---------------------------------------------------------------------------------------------

  logic overflow_write;  // WQ_OVERFLOW, byte 0

  assign overflow_write = do_write && page_reg && (word_offset == OffOverflow) && req_i.be[0];

  always_comb begin : proc_pulses
    for (int unsigned q = 0; q < NumQ; q++) begin
      logic status_write;
      logic ctrl_write;
      status_write = do_write && qhit[q] && (qword == QWordStatus) && req_i.be[2];
      ctrl_write = do_write && qhit[q] && (qword == QWordCtrl) && req_i.be[0];
      flush_o[q] = ctrl_write && req_i.wdata[CtrlFlushBit];
      clear_cnt_o[q] = ctrl_write && req_i.wdata[CtrlClearBit];
      clr_overflow_o[q] = (status_write && req_i.wdata[StatOverflowBit])
                       || (overflow_write && req_i.wdata[q]);
      clr_high_o[q] = status_write && req_i.wdata[StatHighBit];
      clr_low_o[q] = status_write && req_i.wdata[StatLowBit];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------

  logic [31:0] page_rdata;
  logic        page_hit;
  logic [31:0] queue_rdata;
  logic [31:0] pop_rdata;

  always_comb begin : proc_page_read
    page_rdata = '0;
    page_hit   = page_reg;
    case (word_offset)
      OffId:       page_rdata = IdValue;
      OffConfig: begin
        page_rdata[3:0]   = 4'(NumQ);
        page_rdata[11:8]  = 4'($clog2(Depth));
        page_rdata[15:12] = 4'(Cfg.NumClasses);
        page_rdata[19:16] = 4'(NumCores);
      end
      OffOverflow: page_rdata[NumQ-1:0] = overflow_i;
      OffIrq:      page_rdata[NumQ-1:0] = irq_queue_i;
      OffNonEmpty: page_rdata[NumQ-1:0] = nonempty_i;
      OffWaiting: begin
        page_rdata[NumCores-1:0] = waiting_i;
        page_rdata[8+:NumCores]  = parked_i;
      end
      default:     page_hit = 1'b0;
    endcase
  end

  always_comb begin : proc_queue_read
    queue_rdata = '0;
    for (int unsigned q = 0; q < NumQ; q++) begin
      if (qhit[q]) begin
        case (qword)
          QWordCfg: begin
            queue_rdata[CfgEnBit]                 = en_q[q];
            queue_rdata[CfgClassLsb+:ClsBits]     = class_q[q];
            queue_rdata[CfgWeightLsb+:8]          = weight_q[q];
            queue_rdata[CfgAffinityLsb+:NumCores] = affinity_q[q];
            queue_rdata[CfgHighIeBit]             = high_ie_q[q];
            queue_rdata[CfgLowIeBit]              = low_ie_q[q];
          end
          QWordMark:    queue_rdata = mark_q[q];
          QWordStatus: begin
            queue_rdata[OccBits-1:0]     = occ_i[q];
            queue_rdata[StatOverflowBit] = overflow_i[q];
            queue_rdata[StatHighBit]     = high_flag_i[q];
            queue_rdata[StatLowBit]      = low_flag_i[q];
            queue_rdata[StatFullBit]     = full_i[q];
          end
          QWordPushed:  queue_rdata = pushed_i[q];
          QWordPopped:  queue_rdata = popped_i[q];
          QWordDropped: queue_rdata = dropped_i[q];
          default:      queue_rdata = '0;  // QCTRL is write-only
        endcase
      end
    end
  end

  always_comb begin : proc_pop_read
    pop_rdata = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (pop_block == CoreIdxBits'(c)) begin
        if (pop_hi_hit) pop_rdata = pop_hi_i[c];
        if (pop_status_hit) pop_rdata = pop_status_i[c];
      end
    end
    if (is_pop) begin
      pop_rdata = EmptyValue;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pop requests and answers at acceptance
  // ---------------------------------------------------------------------------------------------

  logic pop_to_dispatch;
  logic offset_ok;

  assign pop_to_dispatch = req_valid_i && !req_i.we && is_pop && owner
                        && (req_i.src < SrcBits'(NumCores));
  // QPOP and QTRYPOP of an absent queue are offsets without a register, except for the block's
  // own core, whose directed pop the dispatcher answers ERROR (with POP_STATUS).
  logic pop_queue_absent;

  assign pop_queue_absent = is_directed && !QueuePresent[pop_queue];
  assign offset_ok = page_hit || queue_ok || pop_hi_hit || pop_status_hit
                  || (is_pop && (!pop_queue_absent || pop_to_dispatch));

  always_comb begin : proc_pop_req
    pop_req_o           = '0;
    pop_req_o.core      = pop_block;
    pop_req_o.try_pop   = is_try;
    pop_req_o.directed  = is_directed;
    pop_req_o.dir_queue = pop_queue;
    pop_req_o.mask      = is_directed ? (MaxQueues'(1) << pop_queue) : '1;
  end

  assign pop_req_valid_o = pop_to_dispatch;
  assign imm_valid_o = req_valid_i && !pop_to_dispatch;
  assign imm_src_o = req_i.src;
  assign imm_err_o = !offset_ok;
  // The page-level decode looks at the offset only: through the alias sub-window the same
  // offsets are the pop block's, so its read data must not reach the answer there.
  assign imm_rdata_o = (!offset_ok || req_i.we) ? 32'd0
                     : ((page_hit ? page_rdata : 32'd0) | queue_rdata | pop_rdata);

  // Byte offsets inside a word select nothing.
  logic unused_offset_bits;
  assign unused_offset_bits = ^req_i.offset[1:0];

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(qhit))
  else $error("dl_wq_regs: two queue blocks selected");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && req_alias_i |-> req_i.src < SrcBits'(NumCores))
  else $error("dl_wq_regs: alias access from a requester that is not a core");
`endif

endmodule
