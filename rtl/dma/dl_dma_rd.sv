// dl_dma_rd: read side of one DMA channel. Splits each row into bursts of at most 16 beats that
// end at the row's end and never cross 4 KiB, one burst per cycle while the reorder buffer has
// credit for it (free beats for its length, and room on the next read ID). The burst is
// allocated in the buffer (alloc_valid_o) as it enters the burst register, so the data of every
// burst has its place before the burst is sent. A fabric source sends each burst as an AR
// (local ID = the allocated ID); a scratchpad source offers it beat by beat to the scratchpad
// port engine (beat address, ID, beat index). Counts the ARs without their last R beat and
// flags SLVERR / DECERR on any R beat (rd_err_o). Each allocated burst carries its row's
// descriptor sequence bit (alloc_seq_o).
// Latency: a row at the input gives its first burst in the burst register one cycle later.
// Handshakes: row valid/ready; AR valid/ready (AXI rules: valid and payload held until ready);
// scratchpad beats valid/ready. stop_i stops new bursts and scratchpad beats, never a raised AR.
module dl_dma_rd #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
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
  // rows
  input logic row_valid_i,
  input dl_dma_pkg::rd_row_t row_i,
  output logic row_ready_o,
  // allocation in the reorder buffer: its credit and next read ID, the allocated burst
  input logic [dl_dma_pkg::SlotBits-1:0] alloc_id_i,
  input logic alloc_id_ok_i,
  input logic [dl_dma_pkg::BufFreeBits-1:0] alloc_free_i,
  output logic alloc_valid_o,
  output logic [dl_dma_pkg::LenBits-1:0] alloc_len_o,
  output logic [dl_dma_pkg::SeqBits-1:0] alloc_seq_o,
  // AXI read address
  output logic ar_valid_o,
  output logic [Cfg.AxiAddrBits-1:0] ar_addr_o,
  output logic [dl_dma_pkg::LenBits-1:0] ar_len_o,
  output logic [dl_dma_pkg::SlotBits-1:0] ar_slot_o,
  input logic ar_ready_i,
  // AXI read data: handshake (always ready), last beat, error response
  input logic r_valid_i,
  input logic r_last_i,
  input logic r_err_i,
  output logic rd_err_o,
  // scratchpad read beats to the port engine
  output logic spm_valid_o,
  output logic [31:0] spm_addr_o,
  output logic [dl_dma_pkg::SlotBits-1:0] spm_slot_o,
  output logic [dl_dma_pkg::LenBits-1:0] spm_beat_o,
  input logic spm_ready_i,
  // state
  output logic idle_o,
  output logic quiet_o  // no AR raised or unanswered
);

  import dl_dma_pkg::*;

  localparam int unsigned Lb = beat_log2(Cfg);
  localparam int unsigned Ids = Cfg.DmaBursts;
  localparam int unsigned MaxReads = BurstsPerId * Ids;
  localparam int unsigned CntW = BeatCntBits;
  localparam int unsigned ReadCntW = $clog2(MaxReads + 1);

  if (!dl_pkg::dl_cfg_valid(Cfg) || (Ids > MaxSlots)) begin : gen_cfg_check
    $fatal(1, "dl_dma_rd: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Current row and burst split
  // ---------------------------------------------------------------------------------------------

  logic               row_q;  // a row is being split
  logic [       31:0] row_addr_q;
  logic [   CntW-1:0] row_left_q;
  logic [SeqBits-1:0] row_seq_q;
  logic [        4:0] to_page;  // beats to the next 4 KiB boundary, capped at 16
  logic [        4:0] burst_beats;
  logic               burst_go;  // a burst is formed this cycle
  logic               row_last;  // ... and it ends the row
  logic               burst_free;  // the burst register is free or freed this cycle
  logic               credit;  // the reorder buffer can take the burst

  // The last 16 beats before a 4 KiB boundary have the address bits above the low four beat
  // bits all ones; there the burst stops at the boundary.
  assign to_page     = (&row_addr_q[11:Lb+4]) ? (5'd16 - 5'(row_addr_q[Lb+3:Lb])) : 5'd16;
  assign burst_beats = ((row_left_q < CntW'(to_page)) ? 5'(row_left_q) : to_page);
  assign row_last    = (row_left_q == CntW'(burst_beats));
  assign credit      = alloc_id_ok_i && (alloc_free_i >= BufFreeBits'(burst_beats));
  assign burst_go    = row_q && credit && burst_free && !stop_i;
  assign row_ready_o = !row_q || (burst_go && row_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_row_state
    if (!rst_ni) begin
      row_q <= 1'b0;
    end else if (flush_i) begin
      row_q <= 1'b0;
    end else if (row_ready_o) begin
      row_q <= row_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin : proc_row_data
    if (row_ready_o) begin
      row_addr_q <= row_i.addr;
      row_left_q <= row_i.beats;
      row_seq_q  <= row_i.seq;
    end else if (burst_go) begin
      row_addr_q <= row_addr_q + (32'(burst_beats) << Lb);
      row_left_q <= row_left_q - CntW'(burst_beats);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Burst register: the AR, or the scratchpad read sequencer
  // ---------------------------------------------------------------------------------------------

  logic                 burst_q;
  logic [         31:0] burst_addr_q;  // next beat address (scratchpad)
  logic [UpperBits-1:0] burst_upper_q;
  logic [  LenBits-1:0] burst_len_q;
  logic [  LenBits-1:0] burst_beat_q;
  logic [ SlotBits-1:0] burst_slot_q;
  logic                 ar_hs;
  logic                 spm_hs;
  logic                 burst_done;

  assign ar_hs      = ar_valid_o && ar_ready_i;
  assign spm_hs     = spm_valid_o && spm_ready_i;
  assign burst_done = ar_hs || (spm_hs && (burst_beat_q == burst_len_q));
  assign burst_free = !burst_q || burst_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_burst_state
    if (!rst_ni) begin
      burst_q <= 1'b0;
    end else if (flush_i) begin
      burst_q <= 1'b0;
    end else if (burst_go) begin
      burst_q <= 1'b1;
    end else if (burst_done) begin
      burst_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_burst_data
    if (burst_go) begin
      burst_addr_q  <= row_addr_q;
      burst_upper_q <= upper_bits_i;
      burst_len_q   <= LenBits'(burst_beats - 5'd1);
      burst_beat_q  <= '0;
      burst_slot_q  <= alloc_id_i;
    end else if (spm_hs) begin
      burst_addr_q <= burst_addr_q + (32'd1 << Lb);
      burst_beat_q <= burst_beat_q + LenBits'(1);
    end
  end

  assign alloc_valid_o = burst_go;
  assign alloc_len_o   = LenBits'(burst_beats - 5'd1);
  assign alloc_seq_o   = row_seq_q;

  // A raised AR is held until its ready whatever stop_i does (AXI rule).
  assign ar_valid_o    = burst_q && (kind_i == KindFabric);
  assign ar_addr_o     = {burst_upper_q, burst_addr_q[30:0]};
  assign ar_len_o      = burst_len_q;
  assign ar_slot_o     = burst_slot_q;

  assign spm_valid_o   = burst_q && (kind_i == KindSpm) && !stop_i;
  assign spm_addr_o    = burst_addr_q;
  assign spm_slot_o    = burst_slot_q;
  assign spm_beat_o    = burst_beat_q;

  // ---------------------------------------------------------------------------------------------
  // Outstanding reads and errors
  // ---------------------------------------------------------------------------------------------

  logic [ReadCntW-1:0] reads_out_q;
  logic                r_last_hs;

  assign r_last_hs = r_valid_i && r_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_reads_out
    if (!rst_ni) begin
      reads_out_q <= '0;
    end else begin
      reads_out_q <= reads_out_q + ReadCntW'(ar_hs) - ReadCntW'(r_last_hs);
    end
  end

  assign rd_err_o = r_valid_i && r_err_i;
  assign quiet_o  = !ar_valid_o && (reads_out_q == '0);
  assign idle_o   = !row_q && !burst_q && (reads_out_q == '0);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
    ar_addr_o
  ) && $stable(
    ar_len_o
  ) && $stable(
    ar_slot_o
  ));
  ar_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> (13'(ar_addr_o[11:0]) + ((13'(ar_len_o) + 13'd1) << Lb)) <= 13'h1000);
  burst_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_go |-> (burst_beats != '0) && (burst_beats <= 5'd16) &&
    (CntW'(burst_beats) <= row_left_q));
  r_only_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_last_hs |-> reads_out_q != '0);
  reads_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_out_q <= ReadCntW'(MaxReads));
  no_flush_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> quiet_o);
`endif

endmodule
