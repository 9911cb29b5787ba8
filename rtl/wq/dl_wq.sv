// dl_wq: the work-queue dispatcher. Cfg.NumQueues queues of Cfg.QueueDepth 64-bit descriptors
// in one descriptor RAM (dl_wq_store), pushed from the slave port; popped by the cores through
// the register bus (page PageWq and the alias sub-window AliasWqOffset) with a blocking read
// that parks the core until a descriptor it may take arrives, or a try-pop (dl_wq_dispatch);
// register decode and configuration (dl_wq_regs); answers and the response port (dl_wq_rsp).
// Register port: request valid/ready (ready always 1), response valid/ready tagged with src, in
// any order across requesters. Plain accesses answer in the second cycle after acceptance; a pop
// that finds a descriptor in the fourth; a parked pop in the fourth after the push that serves
// it. park_o / withdraw_i: unit interfaces, Blocking reads, park and withdraw. Push port:
// push_ready_o always 1, one registered response the cycle after every push. event_o: one-cycle
// pulses (queue became non-empty or crossed its high watermark), irq_host_o a registered level.
// Microarchitecture and register map: the work-queue dispatcher document.
module dl_wq #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter  type             reg_req_t  = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t  = dl_pkg::dl_reg_rsp_t,
  parameter  type             push_t     = dl_pkg::dl_wq_push_t,
  localparam int unsigned     NumRegSrcs = dl_pkg::dl_reg_srcs(Cfg),
  localparam int unsigned     NumQ       = Cfg.NumQueues
) (
  // clock and reset
  input  logic                      clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                      rst_ni,
  // verilator lint_on SYNCASYNCNET
  // register target port (page PageWq)
  input  logic                      reg_req_valid_i,
  output logic                      reg_req_ready_o,
  input  reg_req_t                  reg_req_i,
  input  logic                      reg_req_alias_i,
  output logic                      reg_rsp_valid_o,
  input  logic                      reg_rsp_ready_i,
  output reg_rsp_t                  reg_rsp_o,
  // blocking reads: withdraw (level) and park (register) per requester
  input  logic     [NumRegSrcs-1:0] withdraw_i,
  output logic     [NumRegSrcs-1:0] park_o,
  // push port (slave port)
  input  logic                      push_valid_i,
  input  push_t                     push_i,
  output logic                      push_ready_o,
  output logic                      push_rsp_valid_o,
  output logic                      push_rsp_err_o,
  // event lines (dl_event) and host interrupt source
  output logic     [      NumQ-1:0] event_o,
  output logic                      irq_host_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_wq: invalid configuration");
  end
  if ((NumQ < 2) || (NumQ > dl_wq_pkg::MaxQueues) || (Cfg.QueueDepth < 2)
      || (Cfg.QueueDepth > 32768)) begin : gen_size_check
    $fatal(1, "dl_wq: 2 to 8 queues of 2 to 32768 descriptors");
  end
  if ($bits(push_i.queue_idx) != dl_wq_pkg::QueueIdxBits) begin : gen_push_check
    $fatal(1, "dl_wq: the push's queue index must be 3 bits");
  end

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned Depth = Cfg.QueueDepth;
  localparam int unsigned OccBits = $clog2(Depth + 1);
  localparam int unsigned QBits = $clog2(NumQ);
  localparam int unsigned ClsBits = dl_pkg::ClassBits;
  localparam int unsigned MarkBits = dl_wq_pkg::MarkBits;
  localparam int unsigned CBits = dl_wq_pkg::CoreIdxBits;

  // ---------------------------------------------------------------------------------------------
  // Signals between the parts
  // ---------------------------------------------------------------------------------------------

  logic                [              NumQ-1:0]               en;
  logic                [              NumQ-1:0][ ClsBits-1:0] cls;
  logic                [              NumQ-1:0][         7:0] weight;
  logic                [              NumQ-1:0][NumCores-1:0] affinity;
  logic                [              NumQ-1:0]               high_ie;
  logic                [              NumQ-1:0]               low_ie;
  logic                [              NumQ-1:0][MarkBits-1:0] high;
  logic                [              NumQ-1:0][MarkBits-1:0] low;
  logic                [              NumQ-1:0]               flush;
  logic                [              NumQ-1:0]               clear_cnt;
  logic                [              NumQ-1:0]               clr_overflow;
  logic                [              NumQ-1:0]               clr_high;
  logic                [              NumQ-1:0]               clr_low;
  logic                [              NumQ-1:0][ OccBits-1:0] occ;
  logic                [              NumQ-1:0]               nonempty;
  logic                [              NumQ-1:0]               full;
  logic                [              NumQ-1:0]               overflow;
  logic                [              NumQ-1:0]               high_flag;
  logic                [              NumQ-1:0]               low_flag;
  logic                [              NumQ-1:0]               irq_queue;
  logic                [              NumQ-1:0][        31:0] pushed;
  logic                [              NumQ-1:0][        31:0] popped;
  logic                [              NumQ-1:0][        31:0] dropped;
  logic                [          NumCores-1:0]               waiting;
  logic                [          NumCores-1:0]               parked;
  logic                [          NumCores-1:0][        31:0] pop_hi;
  logic                [          NumCores-1:0][        31:0] pop_status;
  logic                                                       pop_req_valid;
  dl_wq_pkg::pop_req_t                                        pop_req;
  logic                                                       imm_valid;
  logic                [dl_pkg::RegSrcBits-1:0]               imm_src;
  logic                [                  31:0]               imm_rdata;
  logic                                                       imm_err;
  logic                                                       pop_valid;
  logic                [              NumQ-1:0]               pop_onehot;
  logic                [             QBits-1:0]               pop_queue;
  logic                [                  63:0]               rd_data;
  logic                                                       desc_valid;
  logic                [             CBits-1:0]               desc_core;
  logic                [                  31:0]               desc_low;
  logic                [          NumCores-1:0]               ans_valid;
  logic                [          NumCores-1:0]               ans_err;
  logic                [          NumCores-1:0]               rsp_pending;

  assign reg_req_ready_o = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // Parts
  // ---------------------------------------------------------------------------------------------

  dl_wq_regs #(
    .Cfg  (Cfg),
    .req_t(reg_req_t)
  ) u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (reg_req_valid_i),
    .req_i          (reg_req_i),
    .req_alias_i    (reg_req_alias_i),
    .en_o           (en),
    .class_o        (cls),
    .weight_o       (weight),
    .affinity_o     (affinity),
    .high_ie_o      (high_ie),
    .low_ie_o       (low_ie),
    .high_o         (high),
    .low_o          (low),
    .flush_o        (flush),
    .clear_cnt_o    (clear_cnt),
    .clr_overflow_o (clr_overflow),
    .clr_high_o     (clr_high),
    .clr_low_o      (clr_low),
    .occ_i          (occ),
    .nonempty_i     (nonempty),
    .full_i         (full),
    .overflow_i     (overflow),
    .high_flag_i    (high_flag),
    .low_flag_i     (low_flag),
    .irq_queue_i    (irq_queue),
    .pushed_i       (pushed),
    .popped_i       (popped),
    .dropped_i      (dropped),
    .waiting_i      (waiting),
    .parked_i       (parked),
    .pop_hi_i       (pop_hi),
    .pop_status_i   (pop_status),
    .pop_req_valid_o(pop_req_valid),
    .pop_req_o      (pop_req),
    .imm_valid_o    (imm_valid),
    .imm_src_o      (imm_src),
    .imm_rdata_o    (imm_rdata),
    .imm_err_o      (imm_err)
  );

  dl_wq_store #(
    .Cfg   (Cfg),
    .push_t(push_t)
  ) u_store (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .push_valid_i    (push_valid_i),
    .push_i          (push_i),
    .push_ready_o    (push_ready_o),
    .push_rsp_valid_o(push_rsp_valid_o),
    .push_rsp_err_o  (push_rsp_err_o),
    .pop_valid_i     (pop_valid),
    .pop_onehot_i    (pop_onehot),
    .pop_queue_i     (pop_queue),
    .rd_data_o       (rd_data),
    .en_i            (en),
    .high_i          (high),
    .low_i           (low),
    .high_ie_i       (high_ie),
    .low_ie_i        (low_ie),
    .flush_i         (flush),
    .clear_cnt_i     (clear_cnt),
    .clr_overflow_i  (clr_overflow),
    .clr_high_i      (clr_high),
    .clr_low_i       (clr_low),
    .nonempty_o      (nonempty),
    .occ_o           (occ),
    .full_o          (full),
    .overflow_o      (overflow),
    .high_flag_o     (high_flag),
    .low_flag_o      (low_flag),
    .irq_queue_o     (irq_queue),
    .pushed_o        (pushed),
    .popped_o        (popped),
    .dropped_o       (dropped),
    .event_o         (event_o),
    .irq_host_o      (irq_host_o)
  );

  dl_wq_dispatch #(
    .Cfg(Cfg)
  ) u_dispatch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pop_req_valid_i(pop_req_valid),
    .pop_req_i      (pop_req),
    .en_i           (en),
    .nonempty_i     (nonempty),
    .class_i        (cls),
    .weight_i       (weight),
    .affinity_i     (affinity),
    .withdraw_i     (withdraw_i[NumCores-1:0]),
    .park_o         (parked),
    .waiting_o      (waiting),
    .pop_valid_o    (pop_valid),
    .pop_onehot_o   (pop_onehot),
    .pop_queue_o    (pop_queue),
    .rd_data_i      (rd_data),
    .desc_valid_o   (desc_valid),
    .desc_core_o    (desc_core),
    .desc_low_o     (desc_low),
    .ans_valid_o    (ans_valid),
    .ans_err_o      (ans_err),
    .pop_hi_o       (pop_hi),
    .pop_status_o   (pop_status)
  );

  dl_wq_rsp #(
    .Cfg  (Cfg),
    .rsp_t(reg_rsp_t)
  ) u_rsp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .imm_valid_i (imm_valid),
    .imm_src_i   (imm_src),
    .imm_rdata_i (imm_rdata),
    .imm_err_i   (imm_err),
    .ans_valid_i (ans_valid),
    .ans_err_i   (ans_err),
    .desc_valid_i(desc_valid),
    .desc_core_i (desc_core),
    .desc_low_i  (desc_low),
    .rsp_valid_o (reg_rsp_valid_o),
    .rsp_ready_i (reg_rsp_ready_i),
    .rsp_o       (reg_rsp_o),
    .pending_o   (rsp_pending)
  );

  // Only core requesters park; the others are answered at acceptance.
  assign park_o = NumRegSrcs'(parked);

  // Requesters that are not cores never have a parked read to withdraw.
  logic unused_withdraw;
  assign unused_withdraw = ^withdraw_i[NumRegSrcs-1:NumCores];

`ifndef SYNTHESIS
  // Park protocol: park_o[s] is 0 in the cycle of s's response and in the cycle before it.
  for (genvar c = 0; c < NumCores; c++) begin : gen_park_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     park_o[c] |-> !rsp_pending[c] && !(reg_rsp_valid_o &&
                     (reg_rsp_o.src == dl_pkg::RegSrcBits'(c))))
    else $error("dl_wq: core %0d parked while its answer is buffered or leaving", c);
  end
`endif

endmodule
