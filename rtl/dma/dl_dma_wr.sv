// dl_dma_wr: write side of one DMA channel. Fabric destination: the first beat of each burst
// puts {address, length} into the AW FIFO and every beat goes into the W FIFO (20 beats); an AW
// is sent only when the W FIFO holds every beat of its burst not yet claimed by an earlier AW,
// and while fewer than DmaBursts write bursts wait for their B, so the W beats of a sent AW
// follow without a gap; W beats are offered only for sent AWs. SLVERR / DECERR on B is a write
// error (wr_err_o). Scratchpad destination: beats go into a 2-entry FIFO toward the port engine,
// with their descriptor's sequence number. desc_done_o: every write of the current descriptor
// (parity cur_par_i) is answered after its last beat (in_desc_last_i) was taken: for a fabric
// destination the write side is empty; for a scratchpad one that beat has left for the port
// engine and the engine holds no write word of that sequence number's parity (spm_wr_idle_i).
// Latency: a beat is in its FIFO the cycle after it is accepted. Handshakes: input valid/ready
// (ready from registered FIFO state); AW and W valid/ready with AXI rules; scratchpad beats
// valid/ready. stop_i stops new AWs and new scratchpad beats, never a raised AW or the W beats of
// a sent AW; flush_i empties the FIFOs.
module dl_dma_wr #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     BeatBits  = Cfg.MstDataBits,
  localparam int unsigned     BeatBytes = Cfg.MstDataBits / 8,
  localparam int unsigned     UpperBits = Cfg.AxiAddrBits - 31
) (
  // clock and reset
  input logic clk_i,
  input logic rst_ni,
  // channel control
  input logic stop_i,
  input logic flush_i,
  input dl_dma_pkg::side_kind_e kind_i,
  input logic [UpperBits-1:0] upper_bits_i,
  // destination beats from the realigner
  input logic in_valid_i,
  input logic [BeatBits-1:0] in_data_i,
  input logic [BeatBytes-1:0] in_strb_i,
  input logic [31:0] in_addr_i,
  input logic in_first_i,
  input logic [dl_dma_pkg::LenBits-1:0] in_len_i,
  input logic in_last_i,
  input logic [dl_dma_pkg::SeqBits-1:0] in_seq_i,
  input logic in_desc_last_i,
  output logic in_ready_o,
  // completion of the current descriptor's writes
  input logic cur_par_i,  // parity of the current descriptor's sequence number
  output logic desc_done_o,
  // AXI write address, data, response
  output logic aw_valid_o,
  output logic [Cfg.AxiAddrBits-1:0] aw_addr_o,
  output logic [dl_dma_pkg::LenBits-1:0] aw_len_o,
  input logic aw_ready_i,
  output logic w_valid_o,
  output logic [BeatBits-1:0] w_data_o,
  output logic [BeatBytes-1:0] w_strb_o,
  output logic w_last_o,
  input logic w_ready_i,
  input logic b_valid_i,
  input logic b_err_i,
  output logic wr_err_o,
  // scratchpad write beats to the port engine
  output logic spm_valid_o,
  output logic [31:0] spm_addr_o,
  output logic [BeatBytes-1:0] spm_strb_o,
  output logic [BeatBits-1:0] spm_data_o,
  output logic [dl_dma_pkg::SeqBits-1:0] spm_seq_o,
  input logic spm_ready_i,
  input logic [1:0] spm_wr_idle_i,  // no write word of that sequence parity in the engine
  // state
  output logic idle_o,
  output logic quiet_o  // no AW raised, W owed or B due
);

  import dl_dma_pkg::*;

  localparam int unsigned Bursts = Cfg.DmaBursts;
  localparam int unsigned BurstCntW = $clog2(Bursts + 1);
  localparam int unsigned WCntW = $clog2(WFifoDepth + 1);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_dma_wr: invalid configuration");
  end

  typedef struct packed {
    logic [BeatBits-1:0]  data;
    logic [BeatBytes-1:0] strb;
    logic                 last;
  } w_entry_t;

  typedef struct packed {
    logic [Cfg.AxiAddrBits-1:0] addr;
    logic [LenBits-1:0]         len;
  } aw_entry_t;

  typedef struct packed {
    logic [31:0]          addr;
    logic [BeatBytes-1:0] strb;
    logic [BeatBits-1:0]  data;
    logic [SeqBits-1:0]   seq;
    logic                 desc_last;
  } spm_entry_t;

  // ---------------------------------------------------------------------------------------------
  // Input steering
  // ---------------------------------------------------------------------------------------------

  logic       w_push_ready;
  logic       aw_push_ready;
  logic       spm_push_ready;
  logic       fab;
  logic       w_push;
  logic       aw_push;
  logic       spm_push;
  w_entry_t   w_in;
  aw_entry_t  aw_in;
  spm_entry_t spm_in;

  assign fab = (kind_i == KindFabric);
  assign in_ready_o = fab ? (w_push_ready && (!in_first_i || aw_push_ready)) : spm_push_ready;
  assign w_push = in_valid_i && in_ready_o && fab;
  assign aw_push = w_push && in_first_i;
  assign spm_push = in_valid_i && in_ready_o && !fab;

  assign w_in = '{data: in_data_i, strb: in_strb_i, last: in_last_i};
  assign aw_in = '{addr: {upper_bits_i, in_addr_i[30:0]}, len: in_len_i};
  assign spm_in = '{
      addr: in_addr_i,
      strb: in_strb_i,
      data: in_data_i,
      seq: in_seq_i,
      desc_last: in_desc_last_i
    };

  // ---------------------------------------------------------------------------------------------
  // Fabric: AW FIFO, W FIFO, claimed beats, outstanding bursts
  // ---------------------------------------------------------------------------------------------

  logic aw_head_valid;
  aw_entry_t aw_head;
  logic aw_pop;
  logic w_head_valid;
  w_entry_t w_head;
  logic w_hs;
  logic [WCntW-1:0] w_usage;
  logic [$clog2(AwFifoDepth+1)-1:0] aw_usage;
  logic [WCntW-1:0] unclaimed_q;  // beats in the W FIFO not covered by a raised or sent AW
  logic [WCntW-1:0] claimed_q;  // beats of sent AWs not yet sent on W
  logic [WCntW-1:0] aw_beats;  // beats of the raised AW
  logic [BurstCntW-1:0] writes_out_q;  // AWs sent without their B
  logic aw_q;
  aw_entry_t aw_reg_q;
  logic aw_hs;
  logic [WCntW-1:0] head_beats;

  assign head_beats = WCntW'(aw_head.len) + WCntW'(1);
  assign aw_beats = WCntW'(aw_reg_q.len) + WCntW'(1);
  assign aw_hs = aw_q && aw_ready_i;
  assign aw_pop     = aw_head_valid && !stop_i && (unclaimed_q >= head_beats) &&
                      ((writes_out_q + BurstCntW'(aw_q)) < BurstCntW'(Bursts)) &&
                      (!aw_q || aw_ready_i);
  assign w_hs = w_valid_o && w_ready_i;

  dl_fifo_sync #(
    .data_t     (aw_entry_t),
    .Depth      (AwFifoDepth),
    .FallThrough(1'b0)
  ) u_aw_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(aw_push),
    .push_ready_o(aw_push_ready),
    .push_data_i (aw_in),
    .pop_valid_o (aw_head_valid),
    .pop_ready_i (aw_pop),
    .pop_data_o  (aw_head),
    .usage_o     (aw_usage)
  );

  dl_fifo_sync #(
    .data_t     (w_entry_t),
    .Depth      (WFifoDepth),
    .FallThrough(1'b0)
  ) u_w_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(w_push),
    .push_ready_o(w_push_ready),
    .push_data_i (w_in),
    .pop_valid_o (w_head_valid),
    .pop_ready_i (w_hs),
    .pop_data_o  (w_head),
    .usage_o     (w_usage)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_aw_state
    if (!rst_ni) begin
      aw_q         <= 1'b0;
      unclaimed_q  <= '0;
      claimed_q    <= '0;
      writes_out_q <= '0;
    end else begin
      if (aw_pop) begin
        aw_q <= 1'b1;
      end else if (aw_hs) begin
        aw_q <= 1'b0;
      end
      writes_out_q <= writes_out_q + BurstCntW'(aw_hs) - BurstCntW'(b_valid_i);
      if (flush_i) begin
        unclaimed_q <= '0;
        claimed_q   <= '0;
      end else begin
        unclaimed_q <= unclaimed_q + WCntW'(w_push) - (aw_pop ? head_beats : '0);
        claimed_q   <= claimed_q + (aw_hs ? aw_beats : '0) - WCntW'(w_hs);
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_aw_data
    if (aw_pop) begin
      aw_reg_q <= aw_head;
    end
  end

  // A raised AW is held until its ready whatever stop_i does (AXI rule).
  assign aw_valid_o = aw_q;
  assign aw_addr_o  = aw_reg_q.addr;
  assign aw_len_o   = aw_reg_q.len;
  assign w_valid_o  = w_head_valid && (claimed_q != '0);
  assign w_data_o   = w_head.data;
  assign w_strb_o   = w_head.strb;
  assign w_last_o   = w_head.last;
  assign wr_err_o   = b_valid_i && b_err_i;

  // ---------------------------------------------------------------------------------------------
  // Scratchpad beats
  // ---------------------------------------------------------------------------------------------

  logic             spm_head_valid;
  spm_entry_t       spm_head;
  logic       [1:0] spm_usage;

  dl_fifo_sync #(
    .data_t     (spm_entry_t),
    .Depth      (2),
    .FallThrough(1'b0)
  ) u_spm_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(spm_push),
    .push_ready_o(spm_push_ready),
    .push_data_i (spm_in),
    .pop_valid_o (spm_head_valid),
    .pop_ready_i (spm_ready_i && !stop_i),
    .pop_data_o  (spm_head),
    .usage_o     (spm_usage)
  );

  assign spm_valid_o = spm_head_valid && !stop_i;
  assign spm_addr_o  = spm_head.addr;
  assign spm_strb_o  = spm_head.strb;
  assign spm_data_o  = spm_head.data;
  assign spm_seq_o   = spm_head.seq;

  assign quiet_o     = !aw_q && (writes_out_q == '0) && (claimed_q == '0);
  assign idle_o      = quiet_o && (w_usage == '0) && (aw_usage == '0) && (spm_usage == '0);

  // ---------------------------------------------------------------------------------------------
  // Completion of a descriptor's writes
  // ---------------------------------------------------------------------------------------------

  // fab_last_q: the last beat of the (only) descriptor in flight is in the W FIFO or sent.
  // Scratchpad: the port engine counts the words inside by the parity of their descriptor's
  // sequence number; last_cnt_q[p] counts the descriptors of parity p whose last beat has entered
  // the engine and which have not completed (updated in the same cycle as the engine's count).
  // Beats enter in descriptor order, so a nonzero count of the current descriptor's parity means
  // its last beat has entered; a zero word count of that parity then means all its words are
  // answered (words of a later descriptor of the same parity only delay it).
  localparam int unsigned LastCntW = $clog2(DescDepth + 2);

  logic                     fab_last_q;
  logic [1:0][LastCntW-1:0] last_cnt_q;
  logic                     spm_hs;
  logic                     cur_par;

  assign spm_hs = spm_valid_o && spm_ready_i;
  assign cur_par = cur_par_i;
  assign desc_done_o = fab ? (fab_last_q && idle_o) :
                             ((last_cnt_q[cur_par] != '0) && spm_wr_idle_i[cur_par]);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_done
    if (!rst_ni) begin
      fab_last_q <= 1'b0;
      last_cnt_q <= '0;
    end else if (flush_i) begin
      fab_last_q <= 1'b0;
      last_cnt_q <= '0;
    end else begin
      if (w_push && in_desc_last_i) begin
        fab_last_q <= 1'b1;
      end else if (desc_done_o && fab) begin
        fab_last_q <= 1'b0;
      end
      for (int unsigned q = 0; q < 2; q++) begin
        last_cnt_q[q] <= last_cnt_q[q] +
                         LastCntW'(spm_hs && spm_head.desc_last && (spm_head.seq[0] == 1'(q))) -
                         LastCntW'(desc_done_o && !fab && (cur_par == 1'(q)));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
    aw_addr_o
  ) && $stable(
    aw_len_o
  ));
  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
    w_data_o
  ) && $stable(
    w_strb_o
  ) && $stable(
    w_last_o
  ));
  aw_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> (13'(aw_addr_o[11:0]) + ((13'(aw_len_o) + 13'd1) << beat_log2(
    Cfg
  ))) <= 13'h1000);
  b_only_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> writes_out_q != '0);
  claims_cover_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(unclaimed_q) + 32'(aw_q ? aw_beats : '0) + 32'(claimed_q) == 32'(w_usage));
  writes_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_out_q <= BurstCntW'(Bursts));
  // A fabric destination never has two descriptors in flight.
  last_cnt_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(last_cnt_q[0]) + 32'(last_cnt_q[1]) <= DescDepth + 1);
  one_fabric_descriptor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push && in_desc_last_i |-> !fab_last_q);
  no_flush_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> quiet_o);
`endif

endmodule
