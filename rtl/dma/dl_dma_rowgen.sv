// dl_dma_rowgen: row generator of one DMA channel. start_i loads the active descriptor; then one
// row per cycle, while both row FIFOs have room and stop_i is low, it computes the row's start
// addresses (the previous row's plus the strides), checks that its first and last source and
// destination bytes lie in the descriptor's regions, and pushes the row to the read side's FIFO
// (beat-aligned source address, source beats) and to the realigner's FIFO (destination address,
// beats of both sides, byte shift, edge offsets). The first illegal row stops it with src_err_o
// or dst_err_o; done_o rises with the last row or the illegal one. Kinds come from bit 31 of the
// descriptor's addresses (fabric or scratchpad). Every row carries the descriptor's sequence bit
// (start_seq_i), and the last row of a descriptor whose rows are all legal carries desc_last.
// start_i may load the next descriptor as soon as the previous one's rows are done (legally),
// while its rows are still in the FIFOs.
// Latency: a row is on the FIFO outputs the cycle after its push. Handshakes: valid/ready at the
// two FIFO outputs. flush_i empties everything.
// Timing: the row's last-byte adder and the region compare feed the FIFO pushes.
module dl_dma_rowgen #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     AlRowDepth = Cfg.DmaBursts + 2
) (
  // clock and reset
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  // channel control: load a descriptor, stop issue, synchronous flush
  input  logic                                             start_i,
  input  dl_dma_pkg::desc_t                                desc_i,
  input  logic                   [dl_dma_pkg::SeqBits-1:0] start_seq_i,
  input  logic                                             stop_i,
  input  logic                                             flush_i,
  // descriptor kinds and state
  output dl_dma_pkg::side_kind_e                           src_kind_o,
  output dl_dma_pkg::side_kind_e                           dst_kind_o,
  output logic                                             done_o,
  output logic                                             src_err_o,
  output logic                                             dst_err_o,
  output logic                                             empty_o,         // both row FIFOs empty
  // rows for the read side
  output logic                                             rd_row_valid_o,
  output dl_dma_pkg::rd_row_t                              rd_row_o,
  input  logic                                             rd_row_ready_i,
  // rows for the realigner
  output logic                                             al_row_valid_o,
  output dl_dma_pkg::al_row_t                              al_row_o,
  input  logic                                             al_row_ready_i
);

  import dl_dma_pkg::*;

  localparam int unsigned Lb = beat_log2(Cfg);
  localparam int unsigned B = beat_bytes(Cfg);
  localparam int unsigned SpmBits = spm_addr_bits(Cfg);
  localparam int unsigned CntW = BeatCntBits;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_dma_rowgen: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Descriptor registers
  // ---------------------------------------------------------------------------------------------

  logic                          active_q;
  logic                          done_q;
  logic                          src_err_q;
  logic                          dst_err_q;
  side_kind_e                    src_kind_q;
  side_kind_e                    dst_kind_q;
  logic       [            31:0] cur_src_q;
  logic       [            31:0] cur_dst_q;
  logic       [    RowsBits-1:0] rows_left_q;
  logic       [            31:0] src_stride_q;
  logic       [            31:0] dst_stride_q;
  logic       [RowBytesBits-1:0] bytes_m1_q;  // ROW_BYTES - 1
  logic       [  RowBytesBits:0] bytes_pb_q;  // ROW_BYTES + B - 1
  logic       [     SeqBits-1:0] seq_q;

  // ---------------------------------------------------------------------------------------------
  // Row computation
  // ---------------------------------------------------------------------------------------------

  // Only the bits above the scratchpad's size take part in the region compare.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic in_kind(side_kind_e kind, logic [31:0] addr);
    if (kind == KindFabric) begin
      return addr[31];
    end
    return addr[31:SpmBits] == dl_pkg::SpmBase[31:SpmBits];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic    [          31:0] src_last;
  logic    [          31:0] dst_last;
  logic                     src_ok;
  logic                     dst_ok;
  logic    [        Lb-1:0] src_off;
  logic    [        Lb-1:0] dst_off;
  logic    [RowBytesBits:0] src_end;  // offset + ROW_BYTES + B - 1
  logic    [RowBytesBits:0] dst_end;
  logic                     rd_push_ready;
  logic                     al_push_ready;
  logic                     row_go;  // a row is computed this cycle
  logic                     row_push;  // ... and it is legal
  rd_row_t                  rd_row;
  al_row_t                  al_row;

  assign src_last = cur_src_q + 32'(bytes_m1_q);
  assign dst_last = cur_dst_q + 32'(bytes_m1_q);
  assign src_ok   = in_kind(src_kind_q, cur_src_q) && in_kind(src_kind_q, src_last);
  assign dst_ok   = in_kind(dst_kind_q, cur_dst_q) && in_kind(dst_kind_q, dst_last);
  assign src_off  = cur_src_q[Lb-1:0];
  assign dst_off  = cur_dst_q[Lb-1:0];
  assign src_end  = bytes_pb_q + (RowBytesBits + 1)'(src_off);
  assign dst_end  = bytes_pb_q + (RowBytesBits + 1)'(dst_off);

  assign row_go   = active_q && !stop_i && rd_push_ready && al_push_ready;
  assign row_push = row_go && src_ok && dst_ok;

  always_comb begin : proc_row
    rd_row           = '0;
    rd_row.addr      = {cur_src_q[31:Lb], Lb'(0)};
    rd_row.beats     = CntW'(src_end >> Lb);
    rd_row.seq       = seq_q;
    al_row           = '0;
    al_row.seq       = seq_q;
    al_row.desc_last = (rows_left_q == RowsBits'(1));
    al_row.dst_addr  = {cur_dst_q[31:Lb], Lb'(0)};
    al_row.src_beats = CntW'(src_end >> Lb);
    al_row.dst_beats = CntW'(dst_end >> Lb);
    al_row.shift_m1  = OffBits'(Lb'(src_off - dst_off - Lb'(1)));
    al_row.lead      = src_off <= dst_off;
    al_row.first_off = OffBits'(dst_off);
    al_row.last_off  = OffBits'(Lb'(dst_off + bytes_m1_q[Lb-1:0]));
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      active_q  <= 1'b0;
      done_q    <= 1'b0;
      src_err_q <= 1'b0;
      dst_err_q <= 1'b0;
    end else if (flush_i) begin
      active_q  <= 1'b0;
      done_q    <= 1'b0;
      src_err_q <= 1'b0;
      dst_err_q <= 1'b0;
    end else if (start_i) begin
      active_q  <= 1'b1;
      done_q    <= 1'b0;
      src_err_q <= 1'b0;
      dst_err_q <= 1'b0;
    end else if (row_go) begin
      // The source side is checked first: an illegal source range is a read error.
      if (!src_ok) begin
        src_err_q <= 1'b1;
      end else if (!dst_ok) begin
        dst_err_q <= 1'b1;
      end
      if (!row_push || (rows_left_q == RowsBits'(1))) begin
        active_q <= 1'b0;
        done_q   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_desc
    if (start_i) begin
      src_kind_q   <= desc_i.src[31] ? KindFabric : KindSpm;
      dst_kind_q   <= desc_i.dst[31] ? KindFabric : KindSpm;
      cur_src_q    <= desc_i.src;
      cur_dst_q    <= desc_i.dst;
      rows_left_q  <= desc_i.rows;
      src_stride_q <= desc_i.src_stride;
      dst_stride_q <= desc_i.dst_stride;
      bytes_m1_q   <= desc_i.row_bytes - RowBytesBits'(1);
      bytes_pb_q   <= (RowBytesBits + 1)'(desc_i.row_bytes) + (RowBytesBits + 1)'(B - 1);
      seq_q        <= start_seq_i;
    end else if (row_push) begin
      cur_src_q   <= cur_src_q + src_stride_q;
      cur_dst_q   <= cur_dst_q + dst_stride_q;
      rows_left_q <= rows_left_q - RowsBits'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Row FIFOs
  // ---------------------------------------------------------------------------------------------

  logic [$clog2(RdRowDepth+1)-1:0] rd_usage;
  logic [$clog2(AlRowDepth+1)-1:0] al_usage;

  dl_fifo_sync #(
    .data_t     (rd_row_t),
    .Depth      (RdRowDepth),
    .FallThrough(1'b0)
  ) u_rd_rows (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(row_push),
    .push_ready_o(rd_push_ready),
    .push_data_i (rd_row),
    .pop_valid_o (rd_row_valid_o),
    .pop_ready_i (rd_row_ready_i),
    .pop_data_o  (rd_row_o),
    .usage_o     (rd_usage)
  );

  dl_fifo_sync #(
    .data_t     (al_row_t),
    .Depth      (AlRowDepth),
    .FallThrough(1'b0)
  ) u_al_rows (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(row_push),
    .push_ready_o(al_push_ready),
    .push_data_i (al_row),
    .pop_valid_o (al_row_valid_o),
    .pop_ready_i (al_row_ready_i),
    .pop_data_o  (al_row_o),
    .usage_o     (al_usage)
  );

  // The tag is kept by the channel.
  logic unused_tag;
  assign unused_tag = ^desc_i.tag;

  assign src_kind_o = src_kind_q;
  assign dst_kind_o = dst_kind_q;
  assign done_o     = done_q;
  assign src_err_o  = src_err_q;
  assign dst_err_o  = dst_err_q;
  assign empty_o    = (rd_usage == '0) && (al_usage == '0);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A descriptor is loaded when none is in the row generator or the previous one's rows are all
  // produced and legal.
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !active_q && !src_err_q && !dst_err_q);
  legal_descriptor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (desc_i.rows != '0) && (desc_i.row_bytes != '0));
  rows_beats_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_push |-> (rd_row.beats != '0) && (al_row.dst_beats != '0));
  one_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(src_err_q && dst_err_q));
`endif

endmodule
