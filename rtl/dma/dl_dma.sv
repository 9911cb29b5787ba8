// dl_dma: the DMA unit. Register target of page PageDma (dl_dma_regs), Cfg.DmaChannels channels
// (dl_dma_chan: descriptor and completion FIFOs, row generator, read side, reorder buffer,
// realigner, write side), each a burst source of the fabric master, and the scratchpad port
// engine (dl_dma_spm) that shares the DMA word ports among the channels. Each completion entry
// pulses the channel's event line; the host interrupt is the OR of the channels' enabled
// completion and error conditions (DMA document).
// Latency: a push accepted at edge t starts an idle channel's descriptor at edge t + 2; the
// completion event pulses the cycle after the entry is written. Handshakes: register request and
// response valid/ready; fabric sources AXI valid/ready (r_ready and b_ready always 1); scratchpad
// valid/gnt with the response the cycle after the grant. Every output comes from a register
// except the register target's request ready (registered state too) and the sources' r_ready /
// b_ready (constant).
`include "dl_typedef.svh"

module dl_dma #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter  type             src_req_t  = logic,
  parameter  type             src_resp_t = logic,
  parameter  type             spm_req_t  = dl_pkg::dl_spm_req_t,
  parameter  type             spm_rsp_t  = dl_pkg::dl_spm_rsp_t,
  parameter  type             reg_req_t  = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t  = dl_pkg::dl_reg_rsp_t,
  localparam int unsigned     NumCh      = Cfg.DmaChannels,
  localparam int unsigned     Ports      = Cfg.DmaWordPorts,
  localparam int unsigned     UpperBits  = Cfg.AxiAddrBits - 31
) (
  // clock and reset
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // register target (page PageDma)
  input  logic                      reg_req_valid_i,
  output logic                      reg_req_ready_o,
  input  reg_req_t                  reg_req_i,
  output logic                      reg_rsp_valid_o,
  input  logic                      reg_rsp_ready_i,
  output reg_rsp_t                  reg_rsp_o,
  // fabric burst sources, one per channel
  input  logic      [UpperBits-1:0] fabric_upper_bits_i,
  output src_req_t  [    NumCh-1:0] fab_req_o,
  input  src_resp_t [    NumCh-1:0] fab_rsp_i,
  // scratchpad DMA word ports
  output logic      [    Ports-1:0] spm_req_valid_o,
  output spm_req_t  [    Ports-1:0] spm_req_o,
  input  logic      [    Ports-1:0] spm_gnt_i,
  output logic      [    Ports-1:0] spm_cancel_o,
  input  logic      [    Ports-1:0] spm_rsp_valid_i,
  input  spm_rsp_t  [    Ports-1:0] spm_rsp_i,
  // completion events (event lines EvLineDma0 + ch) and host interrupt source HostIrqDma
  output logic      [    NumCh-1:0] event_o,
  output logic                      irq_host_o
);

  `DL_CLUSTER_TYPEDEFS(Cfg)

  import dl_dma_pkg::*;

  localparam int unsigned BeatBits = Cfg.MstDataBits;
  localparam int unsigned BeatBytes = Cfg.MstDataBits / 8;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_dma: invalid configuration");
  end
  if (($bits(
      src_req_t
    ) != $bits(
      dl_src_req_t
    )) || ($bits(
      src_resp_t
    ) != $bits(
      dl_src_resp_t
    )) || ($bits(
      spm_req_t
    ) != $bits(
      dl_pkg::dl_spm_req_t
    )) || ($bits(
      spm_rsp_t
    ) != $bits(
      dl_pkg::dl_spm_rsp_t
    ))) begin : gen_type_check
    $fatal(1, "dl_dma: port structs must be those of DL_CLUSTER_TYPEDEFS(Cfg) and dl_pkg");
  end

  // ---------------------------------------------------------------------------------------------
  // Register target
  // ---------------------------------------------------------------------------------------------

  logic         [NumCh-1:0] push;
  desc_t                    push_desc;
  logic         [NumCh-1:0] push_ok;
  logic         [NumCh-1:0] push_refused;
  logic         [NumCh-1:0] cmd_abort;
  logic         [NumCh-1:0] cmd_restart;
  logic         [NumCh-1:0] cmd_clear;
  logic         [NumCh-1:0] done_pop;
  chan_ctrl_t   [NumCh-1:0] ctrl;
  chan_status_t [NumCh-1:0] status;

  dl_dma_regs #(
    .Cfg      (Cfg),
    .reg_req_t(reg_req_t),
    .reg_rsp_t(reg_rsp_t)
  ) u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (reg_req_valid_i),
    .req_ready_o   (reg_req_ready_o),
    .req_i         (reg_req_i),
    .rsp_valid_o   (reg_rsp_valid_o),
    .rsp_ready_i   (reg_rsp_ready_i),
    .rsp_o         (reg_rsp_o),
    .push_o        (push),
    .push_desc_o   (push_desc),
    .push_ok_i     (push_ok),
    .push_refused_o(push_refused),
    .cmd_abort_o   (cmd_abort),
    .cmd_restart_o (cmd_restart),
    .cmd_clear_o   (cmd_clear),
    .done_pop_o    (done_pop),
    .ctrl_o        (ctrl),
    .status_i      (status)
  );

  // ---------------------------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------------------------

  logic [   NumCh-1:0][     dl_pkg::ClassBits-1:0] ch_class;
  logic [   NumCh-1:0]                             wr_valid;
  logic [   NumCh-1:0][                      31:0] wr_addr;
  logic [   NumCh-1:0][             BeatBytes-1:0] wr_strb;
  logic [   NumCh-1:0][              BeatBits-1:0] wr_data;
  logic [   NumCh-1:0]                             wr_ready;
  logic [   NumCh-1:0]                             rd_valid;
  logic [   NumCh-1:0][                      31:0] rd_addr;
  logic [   NumCh-1:0][              SlotBits-1:0] rd_slot;
  logic [   NumCh-1:0][               LenBits-1:0] rd_beat;
  logic [   NumCh-1:0]                             rd_ready;
  logic [   NumCh-1:0]                             rdata_valid;
  logic [SlotBits-1:0]                             rdata_slot;
  logic [ LenBits-1:0]                             rdata_beat;
  logic [BeatBits-1:0]                             rdata;
  logic [   NumCh-1:0][2**dl_dma_pkg::SeqBits-1:0] spm_wr_err;
  logic [   NumCh-1:0][                       1:0] spm_wr_idle;
  logic [   NumCh-1:0][   dl_dma_pkg::SeqBits-1:0] wr_seq;
  logic [   NumCh-1:0]                             spm_rd_err;
  logic [   NumCh-1:0]                             spm_idle;
  logic [   NumCh-1:0]                             ch_irq;

  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    assign ch_class[c] = ctrl[c].qos_class;

    dl_dma_chan #(
      .Cfg       (Cfg),
      .src_req_t (src_req_t),
      .src_resp_t(src_resp_t)
    ) u_chan (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push[c]),
      .push_desc_i      (push_desc),
      .push_ok_o        (push_ok[c]),
      .push_refused_i   (push_refused[c]),
      .cmd_abort_i      (cmd_abort[c]),
      .cmd_restart_i    (cmd_restart[c]),
      .cmd_clear_i      (cmd_clear[c]),
      .done_pop_i       (done_pop[c]),
      .ctrl_i           (ctrl[c]),
      .status_o         (status[c]),
      .upper_bits_i     (fabric_upper_bits_i),
      .fab_req_o        (fab_req_o[c]),
      .fab_rsp_i        (fab_rsp_i[c]),
      .spm_wr_valid_o   (wr_valid[c]),
      .spm_wr_addr_o    (wr_addr[c]),
      .spm_wr_strb_o    (wr_strb[c]),
      .spm_wr_data_o    (wr_data[c]),
      .spm_wr_seq_o     (wr_seq[c]),
      .spm_wr_ready_i   (wr_ready[c]),
      .spm_rd_valid_o   (rd_valid[c]),
      .spm_rd_addr_o    (rd_addr[c]),
      .spm_rd_slot_o    (rd_slot[c]),
      .spm_rd_beat_o    (rd_beat[c]),
      .spm_rd_ready_i   (rd_ready[c]),
      .spm_rdata_valid_i(rdata_valid[c]),
      .spm_rdata_slot_i (rdata_slot),
      .spm_rdata_beat_i (rdata_beat),
      .spm_rdata_i      (rdata),
      .spm_wr_err_i     (spm_wr_err[c]),
      .spm_rd_err_i     (spm_rd_err[c]),
      .spm_idle_i       (spm_idle[c]),
      .spm_wr_idle_i    (spm_wr_idle[c]),
      .event_o          (event_o[c]),
      .irq_o            (ch_irq[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Scratchpad port engine
  // ---------------------------------------------------------------------------------------------

  dl_dma_spm #(
    .Cfg      (Cfg),
    .spm_req_t(spm_req_t),
    .spm_rsp_t(spm_rsp_t)
  ) u_spm (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .class_i        (ch_class),
    .wr_valid_i     (wr_valid),
    .wr_addr_i      (wr_addr),
    .wr_strb_i      (wr_strb),
    .wr_data_i      (wr_data),
    .wr_seq_i       (wr_seq),
    .wr_ready_o     (wr_ready),
    .rd_valid_i     (rd_valid),
    .rd_addr_i      (rd_addr),
    .rd_slot_i      (rd_slot),
    .rd_beat_i      (rd_beat),
    .rd_ready_o     (rd_ready),
    .rdata_valid_o  (rdata_valid),
    .rdata_slot_o   (rdata_slot),
    .rdata_beat_o   (rdata_beat),
    .rdata_o        (rdata),
    .wr_err_o       (spm_wr_err),
    .rd_err_o       (spm_rd_err),
    .idle_o         (spm_idle),
    .wr_idle_o      (spm_wr_idle),
    .spm_req_valid_o(spm_req_valid_o),
    .spm_req_o      (spm_req_o),
    .spm_gnt_i      (spm_gnt_i),
    .spm_cancel_o   (spm_cancel_o),
    .spm_rsp_valid_i(spm_rsp_valid_i),
    .spm_rsp_i      (spm_rsp_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Host interrupt
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_irq
    if (!rst_ni) begin
      irq_host_o <= 1'b0;
    end else begin
      irq_host_o <= |ch_irq;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  rdata_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rdata_valid));
  push_or_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    push
  ) && ((push & push_refused) == '0));
`endif

endmodule
