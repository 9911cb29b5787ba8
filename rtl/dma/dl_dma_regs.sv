// dl_dma_regs: register target of the DMA unit (page PageDma). Staging registers (SRC, DST,
// ROW_BYTES, ROWS, SRC_STRIDE, DST_STRIDE) once per register-bus requester, so that cores and
// the host build descriptors concurrently; per channel CH_CTRL, CH_PUSH, CH_CMD, CH_STATUS,
// CH_DONE_HEAD and CH_DONE_POP (DMA document, Registers). A push copies the pushing requester's
// staging registers into the channel's descriptor FIFO, or is refused with err.
// Latency: one access at a time; the response is registered, valid the cycle after acceptance
// and held until rsp_ready_i; a write takes effect at the acceptance edge. Handshakes: request
// valid/ready (ready low while a response waits), response valid/ready. Push, command and pop
// outputs are one-cycle pulses in the acceptance cycle.
module dl_dma_regs #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
  parameter  type             reg_req_t = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t = dl_pkg::dl_reg_rsp_t,
  localparam int unsigned     NumCh     = Cfg.DmaChannels
) (
  // clock and reset
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // register target
  input  logic                                 req_valid_i,
  output logic                                 req_ready_o,
  input  reg_req_t                             req_i,
  output logic                                 rsp_valid_o,
  input  logic                                 rsp_ready_i,
  output reg_rsp_t                             rsp_o,
  // channels
  output logic                     [NumCh-1:0] push_o,
  output dl_dma_pkg::desc_t                    push_desc_o,
  input  logic                     [NumCh-1:0] push_ok_i,
  output logic                     [NumCh-1:0] push_refused_o,
  output logic                     [NumCh-1:0] cmd_abort_o,
  output logic                     [NumCh-1:0] cmd_restart_o,
  output logic                     [NumCh-1:0] cmd_clear_o,
  output logic                     [NumCh-1:0] done_pop_o,
  output dl_dma_pkg::chan_ctrl_t   [NumCh-1:0] ctrl_o,
  input  dl_dma_pkg::chan_status_t [NumCh-1:0] status_i
);

  import dl_dma_pkg::*;

  localparam int unsigned NumSrcs = dl_pkg::dl_reg_srcs(Cfg);
  localparam int unsigned ChBits = (NumCh > 1) ? $clog2(NumCh) : 1;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_dma_regs: invalid configuration");
  end
  if (($bits(
      reg_req_t
    ) != $bits(
      dl_pkg::dl_reg_req_t
    )) || ($bits(
      reg_rsp_t
    ) != $bits(
      dl_pkg::dl_reg_rsp_t
    ))) begin : gen_type_check
    $fatal(1, "dl_dma_regs: register structs must be those of dl_pkg");
  end

  typedef struct packed {
    logic [31:0]             src;
    logic [31:0]             dst;
    logic [RowBytesBits-1:0] row_bytes;
    logic [RowsBits-1:0]     rows;
    logic [31:0]             src_stride;
    logic [31:0]             dst_stride;
  } staging_t;

  dl_pkg::dl_reg_req_t req;
  assign req = dl_pkg::dl_reg_req_t'(req_i);

  // A sub-word access addresses its register by the word; its bytes are selected by be.
  logic [11:0] word_offset;
  assign word_offset = {req.offset[11:2], 2'b00};

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------

  logic              accept;
  logic              is_staging;
  logic              is_info;
  logic              is_ch;
  logic [ChBits-1:0] ch;
  logic [       4:0] ch_off;
  logic              ch_exists;
  logic              wr0;  // a write with byte 0 enabled

  assign accept = req_valid_i && req_ready_o;
  assign is_info = (word_offset == OffInfo);
  assign is_staging = (word_offset >= OffSrc) && (word_offset <= OffDstStride);
  assign is_ch = (word_offset[11:7] == OffChBase[11:7]) && (word_offset[4:0] <= ChOffDonePop);
  assign ch = ChBits'(word_offset[6:ChStrideLog2]);
  assign ch_off = word_offset[4:0];
  assign ch_exists = (32'(word_offset[6:ChStrideLog2]) < NumCh);
  assign wr0 = accept && req.we && req.be[0];

  // ---------------------------------------------------------------------------------------------
  // Staging registers, one set per requester
  // ---------------------------------------------------------------------------------------------

  staging_t [NumSrcs-1:0] staging_q;
  staging_t               stage;  // the requester's own set

  assign stage = staging_q[req.src];

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [3:0] be);
    logic [31:0] value;
    for (int unsigned b = 0; b < 4; b++) begin
      value[8*b+:8] = be[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return value;
  endfunction

  for (genvar s = 0; s < NumSrcs; s++) begin : gen_staging
    logic write;
    assign write = accept && req.we && is_staging && (32'(req.src) == s);

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_staging
      if (!rst_ni) begin
        staging_q[s] <= '0;
      end else if (write) begin
        case (word_offset)
          OffSrc:  staging_q[s].src <= merge(staging_q[s].src, req.wdata, req.be);
          OffDst:  staging_q[s].dst <= merge(staging_q[s].dst, req.wdata, req.be);
          OffRowBytes: begin
            staging_q[s].row_bytes <=
              RowBytesBits'(merge(32'(staging_q[s].row_bytes), req.wdata, req.be));
          end
          OffRows: begin
            staging_q[s].rows <= RowsBits'(merge(32'(staging_q[s].rows), req.wdata, req.be));
          end
          OffSrcStride: begin
            staging_q[s].src_stride <= merge(staging_q[s].src_stride, req.wdata, req.be);
          end
          OffDstStride: begin
            staging_q[s].dst_stride <= merge(staging_q[s].dst_stride, req.wdata, req.be);
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Channel control registers and pulses
  // ---------------------------------------------------------------------------------------------

  chan_ctrl_t [NumCh-1:0] ctrl_q;
  logic                   push_refused;

  assign push_refused = !push_ok_i[ch] || (stage.row_bytes == '0) || (stage.rows == '0);

  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    logic sel;
    assign sel = is_ch && ch_exists && (ch == ChBits'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl
      if (!rst_ni) begin
        ctrl_q[c] <= '{qos_class: CtrlClassReset, irq_done_en: 1'b0, irq_err_en: 1'b0};
      end else if (accept && req.we && sel && (ch_off == ChOffCtrl)) begin
        if (req.be[0]) begin
          ctrl_q[c].qos_class <= req.wdata[1:0];
        end
        if (req.be[1]) begin
          ctrl_q[c].irq_done_en <= req.wdata[CtrlIrqDoneBit];
          ctrl_q[c].irq_err_en  <= req.wdata[CtrlIrqErrBit];
        end
      end
    end

    assign push_o[c]         = wr0 && sel && (ch_off == ChOffPush) && !push_refused;
    assign push_refused_o[c] = wr0 && sel && (ch_off == ChOffPush) && push_refused;
    assign cmd_abort_o[c]    = wr0 && sel && (ch_off == ChOffCmd) && req.wdata[CmdAbortBit];
    assign cmd_restart_o[c]  = wr0 && sel && (ch_off == ChOffCmd) && req.wdata[CmdRestartBit];
    assign cmd_clear_o[c]    = wr0 && sel && (ch_off == ChOffCmd) && req.wdata[CmdClearBit];
    assign done_pop_o[c]     = wr0 && sel && (ch_off == ChOffDonePop);
  end

  assign ctrl_o = ctrl_q;

  always_comb begin : proc_push_desc
    push_desc_o            = '0;
    push_desc_o.src        = stage.src;
    push_desc_o.dst        = stage.dst;
    push_desc_o.row_bytes  = stage.row_bytes;
    push_desc_o.rows       = stage.rows;
    push_desc_o.src_stride = stage.src_stride;
    push_desc_o.dst_stride = stage.dst_stride;
    push_desc_o.tag        = req.wdata[TagBits-1:0];
  end

  // ---------------------------------------------------------------------------------------------
  // Read data and error
  // ---------------------------------------------------------------------------------------------

  logic         [31:0] rdata;
  logic                err;
  chan_status_t        status;
  chan_ctrl_t          ctrl;

  assign status = status_i[ch];
  assign ctrl   = ctrl_q[ch];

  always_comb begin : proc_rdata
    rdata = '0;
    err   = 1'b0;
    if (is_info) begin
      rdata[3:0]   = 4'(NumCh);
      rdata[7:4]   = 4'(Cfg.DmaBursts);
      rdata[11:8]  = 4'(Cfg.DmaWordPorts);
      rdata[15:12] = 4'(DescDepth);
      rdata[19:16] = 4'(DoneDepth);
      rdata[23:20] = 4'(beat_log2(Cfg));
    end else if (is_staging) begin
      case (word_offset)
        OffSrc:       rdata = stage.src;
        OffDst:       rdata = stage.dst;
        OffRowBytes:  rdata = 32'(stage.row_bytes);
        OffRows:      rdata = 32'(stage.rows);
        OffSrcStride: rdata = stage.src_stride;
        OffDstStride: rdata = stage.dst_stride;
        default:      rdata = '0;
      endcase
    end else if (is_ch && ch_exists) begin
      case (ch_off)
        ChOffCtrl: begin
          rdata[1:0]            = ctrl.qos_class;
          rdata[CtrlIrqDoneBit] = ctrl.irq_done_en;
          rdata[CtrlIrqErrBit]  = ctrl.irq_err_en;
        end
        ChOffPush: err = req.we && req.be[0] && push_refused;
        ChOffStatus: begin
          rdata[0]     = status.active;
          rdata[1]     = status.stopped;
          rdata[2]     = status.aborting;
          rdata[3]     = status.error;
          rdata[4]     = status.push_refused;
          rdata[11:8]  = status.queued;
          rdata[15:12] = status.done_count;
          rdata[19:16] = status.credits;
        end
        ChOffDoneHead: begin
          rdata[2:0]   = status.done_head.status;
          rdata[3]     = status.done_head.region;
          rdata[31:16] = status.done_head.tag;
        end
        default:   rdata = '0;  // CH_CMD and CH_DONE_POP read 0
      endcase
    end else begin
      err = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Response register
  // ---------------------------------------------------------------------------------------------

  logic                rsp_valid_q;
  dl_pkg::dl_reg_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_valid
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (accept) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp
    if (accept) begin
      rsp_q <= '{rdata: req.we ? '0 : rdata, err: err, src: req.src};
    end
  end

  assign req_ready_o = !rsp_valid_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = reg_rsp_t'(rsp_q);

  logic unused_req;
  assign unused_req = ^{req.try_only, req.wdata[31:TagBits], req.offset[1:0]};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
    rsp_o
  ));
  push_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(push_o));
  push_only_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push_o & ~push_ok_i) == '0);
  src_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> (32'(req.src) < NumSrcs));
`endif

endmodule
