// dl_dma_chan: one DMA channel. Descriptor FIFO (pushed by the register target), push credits,
// completion FIFO, the channel state (Idle, Run, Drain, Done, Stopped, Discard: DMA document,
// Channel states and completion) and the channel's pipeline: row generator, read side, reorder
// buffer, realigner, write side. Builds the channel's AXI burst source from the read and write
// sides; R data goes into the reorder buffer (or assembled scratchpad reads do).
// Latency: a descriptor pushed at edge t can start at edge t + 2; completion entry and event one
// cycle after the last response. Handshakes: push and commands are single-cycle pulses (push only
// while push_ok_o); AXI source rules (fabric-master document, Sources); scratchpad beats
// valid/ready toward the port engine.
`include "dl_typedef.svh"

module dl_dma_chan #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter  type             src_req_t  = logic,
  parameter  type             src_resp_t = logic,
  localparam int unsigned     BeatBits   = Cfg.MstDataBits,
  localparam int unsigned     BeatBytes  = Cfg.MstDataBits / 8,
  localparam int unsigned     UpperBits  = Cfg.AxiAddrBits - 31
) (
  // clock and reset
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  // register target side
  input  logic                                                push_i,
  input  dl_dma_pkg::desc_t                                   push_desc_i,
  output logic                                                push_ok_o,
  input  logic                                                push_refused_i,
  input  logic                                                cmd_abort_i,
  input  logic                                                cmd_restart_i,
  input  logic                                                cmd_clear_i,
  input  logic                                                done_pop_i,
  input  dl_dma_pkg::chan_ctrl_t                              ctrl_i,
  output dl_dma_pkg::chan_status_t                            status_o,
  // fabric burst source
  input  logic                     [           UpperBits-1:0] upper_bits_i,
  output src_req_t                                            fab_req_o,
  input  src_resp_t                                           fab_rsp_i,
  // scratchpad port engine: write beats, read beats, assembled read data, errors, idle
  output logic                                                spm_wr_valid_o,
  output logic                     [                    31:0] spm_wr_addr_o,
  output logic                     [           BeatBytes-1:0] spm_wr_strb_o,
  output logic                     [            BeatBits-1:0] spm_wr_data_o,
  input  logic                                                spm_wr_ready_i,
  output logic                                                spm_rd_valid_o,
  output logic                     [                    31:0] spm_rd_addr_o,
  output logic                     [dl_dma_pkg::SlotBits-1:0] spm_rd_slot_o,
  output logic                     [ dl_dma_pkg::LenBits-1:0] spm_rd_beat_o,
  input  logic                                                spm_rd_ready_i,
  input  logic                                                spm_rdata_valid_i,
  input  logic                     [dl_dma_pkg::SlotBits-1:0] spm_rdata_slot_i,
  input  logic                     [ dl_dma_pkg::LenBits-1:0] spm_rdata_beat_i,
  input  logic                     [            BeatBits-1:0] spm_rdata_i,
  input  logic                                                spm_wr_err_i,
  input  logic                                                spm_rd_err_i,
  input  logic                                                spm_idle_i,
  // completion event, interrupt request of this channel
  output logic                                                event_o,
  output logic                                                irq_o
);

  import dl_dma_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_dma_chan: invalid configuration");
  end

  localparam int unsigned DescUseW = $clog2(DescDepth + 1);
  localparam int unsigned DoneUseW = $clog2(DoneDepth + 1);

  // ---------------------------------------------------------------------------------------------
  // Descriptor FIFO, credits, completion FIFO
  // ---------------------------------------------------------------------------------------------

  chan_state_e                state_q;
  chan_state_e                state_d;
  logic                       desc_push_ready;
  logic                       desc_valid;
  desc_t                      desc_head;
  logic                       desc_pop;
  logic        [DescUseW-1:0] desc_usage;
  logic        [DoneUseW-1:0] credits_q;
  logic                       done_push;
  done_entry_t                done_entry;
  logic                       done_push_ready;
  logic                       done_valid;
  done_entry_t                done_head;
  logic        [DoneUseW-1:0] done_usage;
  logic                       done_pop;
  logic                       aborting_q;

  assign push_ok_o = desc_push_ready && (credits_q != '0) && !aborting_q;
  assign done_pop  = done_pop_i && done_valid;

  dl_fifo_sync #(
    .data_t     (desc_t),
    .Depth      (DescDepth),
    .FallThrough(1'b0)
  ) u_desc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(push_i),
    .push_ready_o(desc_push_ready),
    .push_data_i (push_desc_i),
    .pop_valid_o (desc_valid),
    .pop_ready_i (desc_pop),
    .pop_data_o  (desc_head),
    .usage_o     (desc_usage)
  );

  // Every queued, active or completed-but-unread descriptor holds one credit, so the completion
  // FIFO always has room for the entries an abort writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_credits
    if (!rst_ni) begin
      credits_q <= DoneUseW'(DoneDepth);
    end else begin
      credits_q <= credits_q - DoneUseW'(push_i) + DoneUseW'(done_pop);
    end
  end

  dl_fifo_sync #(
    .data_t     (done_entry_t),
    .Depth      (DoneDepth),
    .FallThrough(1'b0)
  ) u_done (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(done_push),
    .push_ready_o(done_push_ready),
    .push_data_i (done_entry),
    .pop_valid_o (done_valid),
    .pop_ready_i (done_pop),
    .pop_data_o  (done_head),
    .usage_o     (done_usage)
  );

  // ---------------------------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------------------------

  logic                             start;
  logic                             stop;
  logic                             flush;
  side_kind_e                       src_kind;
  side_kind_e                       dst_kind;
  logic                             rows_done;
  logic                             src_region_err;
  logic                             dst_region_err;
  logic                             rows_empty;
  logic                             rd_row_valid;
  rd_row_t                          rd_row;
  logic                             rd_row_ready;
  logic                             al_row_valid;
  al_row_t                          al_row;
  logic                             al_row_ready;
  logic                             alloc_valid;
  logic       [        LenBits-1:0] alloc_len;
  logic       [       SlotBits-1:0] alloc_id;
  logic                             alloc_id_ok;
  logic       [    BufFreeBits-1:0] alloc_free;
  logic                             ar_valid;
  logic       [Cfg.AxiAddrBits-1:0] ar_addr;
  logic       [        LenBits-1:0] ar_len;
  logic       [       SlotBits-1:0] ar_slot;
  logic                             axi_rd_err;
  logic                             rd_idle;
  logic                             rd_quiet;
  logic                             buf_wr_valid;
  logic       [       SlotBits-1:0] buf_wr_slot;
  logic       [       BeatBits-1:0] buf_wr_data;
  logic                             src_valid;
  logic       [       BeatBits-1:0] src_data;
  logic                             src_ready;
  logic                             buf_idle;
  logic                             dst_valid;
  logic       [       BeatBits-1:0] dst_data;
  logic       [      BeatBytes-1:0] dst_strb;
  logic       [               31:0] dst_addr;
  logic                             dst_first;
  logic       [        LenBits-1:0] dst_len;
  logic                             dst_last;
  logic                             dst_ready;
  logic                             al_idle;
  logic                             aw_valid;
  logic       [Cfg.AxiAddrBits-1:0] aw_addr;
  logic       [        LenBits-1:0] aw_len;
  logic                             w_valid;
  logic       [       BeatBits-1:0] w_data;
  logic       [      BeatBytes-1:0] w_strb;
  logic                             w_last;
  logic                             axi_wr_err;
  logic                             wr_idle;
  logic                             wr_quiet;

  dl_dma_rowgen #(
    .Cfg(Cfg)
  ) u_rowgen (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start),
    .desc_i        (desc_head),
    .stop_i        (stop),
    .flush_i       (flush),
    .src_kind_o    (src_kind),
    .dst_kind_o    (dst_kind),
    .done_o        (rows_done),
    .src_err_o     (src_region_err),
    .dst_err_o     (dst_region_err),
    .empty_o       (rows_empty),
    .rd_row_valid_o(rd_row_valid),
    .rd_row_o      (rd_row),
    .rd_row_ready_i(rd_row_ready),
    .al_row_valid_o(al_row_valid),
    .al_row_o      (al_row),
    .al_row_ready_i(al_row_ready)
  );

  dl_dma_rd #(
    .Cfg(Cfg)
  ) u_rd (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stop_i       (stop),
    .flush_i      (flush),
    .kind_i       (src_kind),
    .upper_bits_i (upper_bits_i),
    .row_valid_i  (rd_row_valid),
    .row_i        (rd_row),
    .row_ready_o  (rd_row_ready),
    .alloc_id_i   (alloc_id),
    .alloc_id_ok_i(alloc_id_ok),
    .alloc_free_i (alloc_free),
    .alloc_valid_o(alloc_valid),
    .alloc_len_o  (alloc_len),
    .ar_valid_o   (ar_valid),
    .ar_addr_o    (ar_addr),
    .ar_len_o     (ar_len),
    .ar_slot_o    (ar_slot),
    .ar_ready_i   (fab_rsp_i.ar_ready),
    .r_valid_i    (fab_rsp_i.r_valid),
    .r_last_i     (fab_rsp_i.r.last),
    .r_err_i      (fab_rsp_i.r.resp[1]),
    .rd_err_o     (axi_rd_err),
    .spm_valid_o  (spm_rd_valid_o),
    .spm_addr_o   (spm_rd_addr_o),
    .spm_slot_o   (spm_rd_slot_o),
    .spm_beat_o   (spm_rd_beat_o),
    .spm_ready_i  (spm_rd_ready_i),
    .idle_o       (rd_idle),
    .quiet_o      (rd_quiet)
  );

  // One writer per descriptor: R beats for a fabric source, assembled reads for a scratchpad one.
  assign buf_wr_valid = fab_rsp_i.r_valid || spm_rdata_valid_i;
  assign buf_wr_slot  = fab_rsp_i.r_valid ? SlotBits'(fab_rsp_i.r.id) : spm_rdata_slot_i;
  assign buf_wr_data  = fab_rsp_i.r_valid ? fab_rsp_i.r.data : spm_rdata_i;

  dl_dma_buf #(
    .Cfg(Cfg)
  ) u_buf (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stop_i       (stop),
    .flush_i      (flush),
    .alloc_id_o   (alloc_id),
    .alloc_id_ok_o(alloc_id_ok),
    .alloc_free_o (alloc_free),
    .alloc_valid_i(alloc_valid),
    .alloc_len_i  (alloc_len),
    .wr_valid_i   (buf_wr_valid),
    .wr_id_i      (buf_wr_slot),
    .wr_data_i    (buf_wr_data),
    .out_valid_o  (src_valid),
    .out_data_o   (src_data),
    .out_ready_i  (src_ready),
    .idle_o       (buf_idle)
  );

  dl_dma_realign #(
    .Cfg(Cfg)
  ) u_realign (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .stop_i     (stop),
    .flush_i    (flush),
    .row_valid_i(al_row_valid),
    .row_i      (al_row),
    .row_ready_o(al_row_ready),
    .in_valid_i (src_valid),
    .in_data_i  (src_data),
    .in_ready_o (src_ready),
    .out_valid_o(dst_valid),
    .out_data_o (dst_data),
    .out_strb_o (dst_strb),
    .out_addr_o (dst_addr),
    .out_first_o(dst_first),
    .out_len_o  (dst_len),
    .out_last_o (dst_last),
    .out_ready_i(dst_ready),
    .idle_o     (al_idle)
  );

  dl_dma_wr #(
    .Cfg(Cfg)
  ) u_wr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .stop_i      (stop),
    .flush_i     (flush),
    .kind_i      (dst_kind),
    .upper_bits_i(upper_bits_i),
    .in_valid_i  (dst_valid),
    .in_data_i   (dst_data),
    .in_strb_i   (dst_strb),
    .in_addr_i   (dst_addr),
    .in_first_i  (dst_first),
    .in_len_i    (dst_len),
    .in_last_i   (dst_last),
    .in_ready_o  (dst_ready),
    .aw_valid_o  (aw_valid),
    .aw_addr_o   (aw_addr),
    .aw_len_o    (aw_len),
    .aw_ready_i  (fab_rsp_i.aw_ready),
    .w_valid_o   (w_valid),
    .w_data_o    (w_data),
    .w_strb_o    (w_strb),
    .w_last_o    (w_last),
    .w_ready_i   (fab_rsp_i.w_ready),
    .b_valid_i   (fab_rsp_i.b_valid),
    .b_err_i     (fab_rsp_i.b.resp[1]),
    .wr_err_o    (axi_wr_err),
    .spm_valid_o (spm_wr_valid_o),
    .spm_addr_o  (spm_wr_addr_o),
    .spm_strb_o  (spm_wr_strb_o),
    .spm_data_o  (spm_wr_data_o),
    .spm_ready_i (spm_wr_ready_i),
    .idle_o      (wr_idle),
    .quiet_o     (wr_quiet)
  );

  // AXI burst source of the channel.
  always_comb begin : proc_fab_req
    fab_req_o          = '0;
    fab_req_o.ar_valid = ar_valid;
    fab_req_o.ar.id    = dl_pkg::FabSrcIdBits'(ar_slot);
    fab_req_o.ar.addr  = ar_addr;
    fab_req_o.ar.len   = 8'(ar_len);
    fab_req_o.ar.size  = 3'(beat_log2(Cfg));
    fab_req_o.ar.burst = `DL_AXI_BURST_INCR;
    fab_req_o.ar.cache = AxCacheDma;
    fab_req_o.aw_valid = aw_valid;
    fab_req_o.aw.addr  = aw_addr;
    fab_req_o.aw.len   = 8'(aw_len);
    fab_req_o.aw.size  = 3'(beat_log2(Cfg));
    fab_req_o.aw.burst = `DL_AXI_BURST_INCR;
    fab_req_o.aw.cache = AxCacheDma;
    fab_req_o.w_valid  = w_valid;
    fab_req_o.w.data   = w_data;
    fab_req_o.w.strb   = w_strb;
    fab_req_o.w.last   = w_last;
    fab_req_o.r_ready  = 1'b1;
    fab_req_o.b_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------------------------

  logic                      err_q;  // an error ends the active descriptor
  logic                      err_write_q;
  logic                      error_flag_q;  // sticky ERROR of CH_STATUS
  logic                      refused_flag_q;  // sticky PUSH_REFUSED of CH_STATUS
  logic        [TagBits-1:0] tag_q;
  logic                      rd_err;
  logic                      wr_err;
  logic                      complete;
  logic                      quiet;
  logic                      abort_new;
  dma_status_e               end_status;

  assign rd_err = axi_rd_err || spm_rd_err_i;
  assign wr_err = axi_wr_err || spm_wr_err_i;
  assign abort_new = cmd_abort_i && !aborting_q;
  assign complete  = rows_done && rows_empty && rd_idle && buf_idle && al_idle && wr_idle &&
                     spm_idle_i;
  assign quiet = rd_quiet && wr_quiet && spm_idle_i;
  assign stop = (state_q != ChRun) || err_q || aborting_q;

  always_comb begin : proc_state_next
    state_d = state_q;
    case (state_q)
      ChIdle: begin
        if (aborting_q) begin
          state_d = ChDiscard;
        end else if (desc_valid) begin
          state_d = ChRun;
        end
      end
      ChRun: begin
        if (err_q || aborting_q) begin
          state_d = ChDrain;
        end else if (complete) begin
          state_d = ChDone;
        end
      end
      ChDrain: begin
        if (quiet) begin
          state_d = ChDone;
        end
      end
      ChDone: begin
        if (aborting_q || abort_new) begin
          state_d = ChDiscard;
        end else if (err_q || src_region_err || dst_region_err) begin
          state_d = ChStopped;
        end else begin
          state_d = ChIdle;
        end
      end
      ChStopped: begin
        if (aborting_q) begin
          state_d = ChDiscard;
        end else if (cmd_restart_i) begin
          state_d = ChIdle;
        end
      end
      ChDiscard: begin
        if (!desc_valid) begin
          state_d = ChIdle;
        end
      end
      default: state_d = ChIdle;
    endcase
  end

  assign start    = (state_q == ChIdle) && !aborting_q && desc_valid;
  assign desc_pop = start || ((state_q == ChDiscard) && desc_valid);
  assign flush    = (state_q == ChDone);

  // Status of the ending descriptor: an error first, then an abort, else OK.
  always_comb begin : proc_end_status
    // An error response decides over an illegal row: the row generator runs ahead of the
    // responses of the rows before it.
    if (err_q) begin
      end_status = err_write_q ? StatusWriteError : StatusReadError;
    end else if (src_region_err) begin
      end_status = StatusReadError;
    end else if (dst_region_err) begin
      end_status = StatusWriteError;
    end else if (aborting_q) begin
      // A descriptor starts only while no abort is pending, so a pending abort was accepted
      // while it was active.
      end_status = StatusAborted;
    end else begin
      end_status = StatusOk;
    end
  end

  always_comb begin : proc_done_entry
    done_push         = 1'b0;
    done_entry        = '0;
    done_entry.status = end_status;
    done_entry.region = !err_q && (src_region_err || dst_region_err);
    done_entry.tag    = tag_q;
    if (state_q == ChDone) begin
      done_push = 1'b1;
    end else if ((state_q == ChDiscard) && desc_valid) begin
      done_push         = 1'b1;
      done_entry.status = StatusAborted;
      done_entry.region = 1'b0;
      done_entry.tag    = desc_head.tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      state_q        <= ChIdle;
      aborting_q     <= 1'b0;
      err_q          <= 1'b0;
      err_write_q    <= 1'b0;
      error_flag_q   <= 1'b0;
      refused_flag_q <= 1'b0;
      event_o        <= 1'b0;
    end else begin
      if (cmd_clear_i) begin
        refused_flag_q <= 1'b0;
      end else if (push_refused_i) begin
        refused_flag_q <= 1'b1;
      end
      state_q <= state_d;
      event_o <= done_push;
      if (abort_new) begin
        aborting_q <= 1'b1;
      end else if ((state_q == ChDiscard) && !desc_valid) begin
        aborting_q <= 1'b0;
      end
      // The first error of the active descriptor decides its status; in one cycle a read error
      // comes first.
      if (flush) begin
        err_q       <= 1'b0;
        err_write_q <= 1'b0;
      end else if (((state_q == ChRun) || (state_q == ChDrain)) && !err_q && (rd_err || wr_err))
          begin
        err_q       <= 1'b1;
        err_write_q <= !rd_err;
      end
      if (cmd_clear_i) begin
        error_flag_q <= 1'b0;
      end else if (done_push && ((done_entry.status == StatusReadError) ||
                                 (done_entry.status == StatusWriteError))) begin
        error_flag_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_tag
    if (start) begin
      tag_q <= desc_head.tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status and interrupt
  // ---------------------------------------------------------------------------------------------

  logic [DescUseW:0] desc_free;

  assign desc_free = (DescUseW + 1)'(DescDepth) - (DescUseW + 1)'(desc_usage);

  always_comb begin : proc_status
    status_o              = '0;
    status_o.active       = (state_q == ChRun) || (state_q == ChDrain) || (state_q == ChDone);
    status_o.stopped      = (state_q == ChStopped);
    status_o.aborting     = aborting_q;
    status_o.error        = error_flag_q;
    status_o.push_refused = refused_flag_q;
    status_o.queued       = 4'(desc_usage);
    status_o.done_count   = 4'(done_usage);
    status_o.credits      = (32'(credits_q) < 32'(desc_free)) ? 4'(credits_q) : 4'(desc_free);
    status_o.done_head    = done_valid ? done_head : '0;
  end

  assign irq_o = (ctrl_i.irq_done_en && done_valid) || (ctrl_i.irq_err_en && error_flag_q);

  // The channel's class is used by the port engine; the beat index of assembled reads equals the
  // slot's received count (asserted in the port engine's order).
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.qos_class, fab_rsp_i.r.user, fab_rsp_i.r.resp[0],
                         fab_rsp_i.b.id, fab_rsp_i.b.resp[0], fab_rsp_i.b.user,
                         fab_rsp_i.r.id[dl_pkg::FabSrcIdBits-1:SlotBits], spm_rdata_beat_i};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  push_only_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_ok_o);
  done_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_push |-> done_push_ready);
  credits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (credits_q <= DoneUseW'(DoneDepth)) &&
    (32'(credits_q) + 32'(desc_usage) + 32'(done_usage) + 32'(status_o.active) == DoneDepth));
  one_buffer_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fab_rsp_i.r_valid && spm_rdata_valid_i));
  rdata_beat_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spm_rdata_valid_i |-> src_kind == KindSpm);
  r_only_fabric_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fab_rsp_i.r_valid |-> src_kind == KindFabric);
  start_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> state_q == ChIdle);
  flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> quiet);
`endif

endmodule
