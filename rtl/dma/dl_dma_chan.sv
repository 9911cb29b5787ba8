// dl_dma_chan: one DMA channel. Wires the descriptor sequencer (descriptor and completion FIFOs,
// channel state, the two descriptors in flight: dl_dma_seq) to the channel's pipeline: row
// generator, read side, reorder buffer, realigner, write side. Builds the channel's AXI burst
// source from the read and write sides; R data goes into the reorder buffer (or assembled
// scratchpad reads do).
// Latency: a descriptor pushed at edge t can start at edge t + 2; completion entry one cycle
// after the descriptor's last write response, its event one cycle later. Handshakes: push and
// commands are single-cycle pulses (push only while push_ok_o); AXI source rules (fabric-master
// document, Sources); scratchpad beats valid/ready toward the port engine.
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
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  // register target side
  input  logic                                                  push_i,
  input  dl_dma_pkg::desc_t                                     push_desc_i,
  output logic                                                  push_ok_o,
  input  logic                                                  push_refused_i,
  input  logic                                                  cmd_abort_i,
  input  logic                                                  cmd_restart_i,
  input  logic                                                  cmd_clear_i,
  input  logic                                                  done_pop_i,
  input  dl_dma_pkg::chan_ctrl_t                                ctrl_i,
  output dl_dma_pkg::chan_status_t                              status_o,
  // fabric burst source
  input  logic                     [             UpperBits-1:0] upper_bits_i,
  output src_req_t                                              fab_req_o,
  input  src_resp_t                                             fab_rsp_i,
  // scratchpad port engine: write beats, read beats, assembled read data, errors, idle
  output logic                                                  spm_wr_valid_o,
  output logic                     [                      31:0] spm_wr_addr_o,
  output logic                     [             BeatBytes-1:0] spm_wr_strb_o,
  output logic                     [              BeatBits-1:0] spm_wr_data_o,
  input  logic                                                  spm_wr_ready_i,
  output logic                                                  spm_rd_valid_o,
  output logic                     [                      31:0] spm_rd_addr_o,
  output logic                     [  dl_dma_pkg::SlotBits-1:0] spm_rd_slot_o,
  output logic                     [   dl_dma_pkg::LenBits-1:0] spm_rd_beat_o,
  input  logic                                                  spm_rd_ready_i,
  input  logic                                                  spm_rdata_valid_i,
  input  logic                     [  dl_dma_pkg::SlotBits-1:0] spm_rdata_slot_i,
  input  logic                     [   dl_dma_pkg::LenBits-1:0] spm_rdata_beat_i,
  input  logic                     [              BeatBits-1:0] spm_rdata_i,
  output logic                     [   dl_dma_pkg::SeqBits-1:0] spm_wr_seq_o,
  input  logic                     [2**dl_dma_pkg::SeqBits-1:0] spm_wr_err_i,
  input  logic                                                  spm_rd_err_i,
  input  logic                                                  spm_idle_i,
  input  logic                     [                       1:0] spm_wr_idle_i,
  // completion event, interrupt request of this channel
  output logic                                                  event_o,
  output logic                                                  irq_o
);

  import dl_dma_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_dma_chan: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------------------------

  logic                             start;
  desc_t                            start_desc;
  logic       [        SeqBits-1:0] start_seq;
  logic                             stop_front;
  logic                             stop_back;
  logic                             flush;
  logic       [        SeqBits-1:0] cur_seq;
  logic                             hold_later;
  logic                             desc_done;
  logic       [        SeqBits-1:0] alloc_seq;
  logic       [        SeqBits-1:0] buf_wr_seq;
  logic       [        SeqBits-1:0] dst_seq;
  logic                             dst_desc_last;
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
    .desc_i        (start_desc),
    .start_seq_i   (start_seq),
    .stop_i        (stop_front),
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
    .stop_i       (stop_front),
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
    .alloc_seq_o  (alloc_seq),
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
    .stop_i       (stop_back),
    .flush_i      (flush),
    .alloc_id_o   (alloc_id),
    .alloc_id_ok_o(alloc_id_ok),
    .alloc_free_o (alloc_free),
    .alloc_valid_i(alloc_valid),
    .alloc_len_i  (alloc_len),
    .alloc_seq_i  (alloc_seq),
    .wr_valid_i   (buf_wr_valid),
    .wr_id_i      (buf_wr_slot),
    .wr_data_i    (buf_wr_data),
    .wr_seq_o     (buf_wr_seq),
    .out_valid_o  (src_valid),
    .out_data_o   (src_data),
    .out_ready_i  (src_ready),
    .idle_o       (buf_idle)
  );

  dl_dma_realign #(
    .Cfg(Cfg)
  ) u_realign (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stop_i         (stop_back),
    .hold_later_i   (hold_later),
    .cur_seq_i      (cur_seq),
    .flush_i        (flush),
    .row_valid_i    (al_row_valid),
    .row_i          (al_row),
    .row_ready_o    (al_row_ready),
    .in_valid_i     (src_valid),
    .in_data_i      (src_data),
    .in_ready_o     (src_ready),
    .out_valid_o    (dst_valid),
    .out_data_o     (dst_data),
    .out_strb_o     (dst_strb),
    .out_addr_o     (dst_addr),
    .out_first_o    (dst_first),
    .out_len_o      (dst_len),
    .out_last_o     (dst_last),
    .out_seq_o      (dst_seq),
    .out_desc_last_o(dst_desc_last),
    .out_ready_i    (dst_ready),
    .idle_o         (al_idle)
  );

  dl_dma_wr #(
    .Cfg(Cfg)
  ) u_wr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .stop_i        (stop_back),
    .flush_i       (flush),
    .kind_i        (dst_kind),
    .upper_bits_i  (upper_bits_i),
    .in_valid_i    (dst_valid),
    .in_data_i     (dst_data),
    .in_strb_i     (dst_strb),
    .in_addr_i     (dst_addr),
    .in_first_i    (dst_first),
    .in_len_i      (dst_len),
    .in_last_i     (dst_last),
    .in_seq_i      (dst_seq),
    .in_desc_last_i(dst_desc_last),
    .in_ready_o    (dst_ready),
    .cur_par_i     (cur_seq[0]),
    .desc_done_o   (desc_done),
    .aw_valid_o    (aw_valid),
    .aw_addr_o     (aw_addr),
    .aw_len_o      (aw_len),
    .aw_ready_i    (fab_rsp_i.aw_ready),
    .w_valid_o     (w_valid),
    .w_data_o      (w_data),
    .w_strb_o      (w_strb),
    .w_last_o      (w_last),
    .w_ready_i     (fab_rsp_i.w_ready),
    .b_valid_i     (fab_rsp_i.b_valid),
    .b_err_i       (fab_rsp_i.b.resp[1]),
    .wr_err_o      (axi_wr_err),
    .spm_valid_o   (spm_wr_valid_o),
    .spm_addr_o    (spm_wr_addr_o),
    .spm_strb_o    (spm_wr_strb_o),
    .spm_data_o    (spm_wr_data_o),
    .spm_seq_o     (spm_wr_seq_o),
    .spm_ready_i   (spm_wr_ready_i),
    .spm_wr_idle_i (spm_wr_idle_i),
    .idle_o        (wr_idle),
    .quiet_o       (wr_quiet)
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
  // Descriptor sequencer
  // ---------------------------------------------------------------------------------------------

  logic pipe_idle;
  logic quiet;

  assign pipe_idle = rows_empty && rd_idle && buf_idle && al_idle && wr_idle && spm_idle_i;
  assign quiet     = rd_quiet && wr_quiet && spm_idle_i;

  dl_dma_seq #(
    .Cfg(Cfg)
  ) u_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .push_i          (push_i),
    .push_desc_i     (push_desc_i),
    .push_ok_o       (push_ok_o),
    .push_refused_i  (push_refused_i),
    .cmd_abort_i     (cmd_abort_i),
    .cmd_restart_i   (cmd_restart_i),
    .cmd_clear_i     (cmd_clear_i),
    .done_pop_i      (done_pop_i),
    .ctrl_i          (ctrl_i),
    .status_o        (status_o),
    .load_o          (start),
    .load_desc_o     (start_desc),
    .load_seq_o      (start_seq),
    .rows_done_i     (rows_done),
    .src_region_err_i(src_region_err),
    .dst_region_err_i(dst_region_err),
    .src_kind_i      (src_kind),
    .dst_kind_i      (dst_kind),
    .pipe_idle_i     (pipe_idle),
    .quiet_i         (quiet),
    .desc_done_i     (desc_done),
    .cur_seq_o       (cur_seq),
    .r_err_i         (axi_rd_err),
    .r_err_seq_i     (buf_wr_seq),
    .spm_rd_err_i    (spm_rd_err_i),
    .b_err_i         (axi_wr_err),
    .spm_wr_err_i    (spm_wr_err_i),
    .hold_later_o    (hold_later),
    .stop_front_o    (stop_front),
    .stop_back_o     (stop_back),
    .flush_o         (flush),
    .event_o         (event_o),
    .irq_o           (irq_o)
  );

  // The beat index of assembled reads equals the slot's received count (asserted in the port
  // engine's order).
  logic unused_rsp;
  assign unused_rsp = ^{fab_rsp_i.r.user, fab_rsp_i.r.resp[0], fab_rsp_i.b.id,
                        fab_rsp_i.b.resp[0], fab_rsp_i.b.user,
                        fab_rsp_i.r.id[dl_pkg::FabSrcIdBits-1:SlotBits], spm_rdata_beat_i};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  one_buffer_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fab_rsp_i.r_valid && spm_rdata_valid_i));
  rdata_beat_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spm_rdata_valid_i |-> src_kind == KindSpm);
  r_only_fabric_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fab_rsp_i.r_valid |-> src_kind == KindFabric);
`endif

endmodule
