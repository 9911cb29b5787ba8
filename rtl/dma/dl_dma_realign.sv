// dl_dma_realign: realigner of one DMA channel. For each row (row FIFO head) it takes the row's
// source beats in order and emits its destination beats. Step i (0 <= i < Kd + 1 - lead) takes
// source beat i if i < Ks (else it is the tail's flush step and takes nothing) and forms
// ({cur, hold} >> 8 * (shift_m1 + 1)) from it and the previous source beat; that is destination
// beat i - 1 + lead, emitted unless lead = 0 and i = 0. With equal offsets (lead = 1, shift B)
// every destination beat is a source beat. Strobes are whole except on the row's first beat
// (bytes from first_off up) and last beat (bytes up to last_off). Each beat carries its address
// and the burst marks of a fabric destination: on the first beat of a burst its length,
// min(16, beats to the next 4 KiB boundary, beats left in the row), and last on its last beat;
// and the row's descriptor sequence number, with desc_last on the last beat of a desc_last row.
// Latency: one cycle, from the input beat to the registered output. Handshakes: valid/ready on
// the input beats and on the output; the row FIFO is popped with the row's last beat. hold_later_i
// stops the rows of descriptors after the current one (cur_seq_i); stop_i
// stops every step; flush_i drops the row in progress and the output.
// Timing: the byte multiplexer (B to 1 per byte) sits between the input FIFO head and the output
// register.
module dl_dma_realign #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     BeatBits  = Cfg.MstDataBits,
  localparam int unsigned     BeatBytes = Cfg.MstDataBits / 8
) (
  // clock and reset
  input logic clk_i,
  input logic rst_ni,
  // channel control
  input logic stop_i,
  // hold the rows of descriptors other than the current one (an error of a later one is seen)
  input logic hold_later_i,
  input logic [dl_dma_pkg::SeqBits-1:0] cur_seq_i,
  input logic flush_i,
  // rows
  input logic row_valid_i,
  input dl_dma_pkg::al_row_t row_i,
  output logic row_ready_o,
  // source beats in order
  input logic in_valid_i,
  input logic [BeatBits-1:0] in_data_i,
  output logic in_ready_o,
  // destination beats
  output logic out_valid_o,
  output logic [BeatBits-1:0] out_data_o,
  output logic [BeatBytes-1:0] out_strb_o,
  output logic [31:0] out_addr_o,
  output logic out_first_o,  // first beat of a burst
  output logic [dl_dma_pkg::LenBits-1:0] out_len_o,  // its beats - 1 (first beat)
  output logic out_last_o,  // last beat of a burst
  output logic [dl_dma_pkg::SeqBits-1:0] out_seq_o,  // descriptor sequence number
  output logic out_desc_last_o,  // descriptor's last beat
  input logic out_ready_i,
  // state
  output logic idle_o
);

  import dl_dma_pkg::*;

  localparam int unsigned Lb = beat_log2(Cfg);
  localparam int unsigned CntW = BeatCntBits;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_dma_realign: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Row progress
  // ---------------------------------------------------------------------------------------------

  logic                first_q;  // the row at the FIFO head has not stepped yet
  logic [    CntW-1:0] src_left_q;  // source beats still to take
  logic [    CntW-1:0] dst_left_q;  // destination beats still to emit
  logic [        31:0] addr_q;  // address of the next destination beat
  logic [         4:0] burst_left_q;  // beats left in the current burst, 0 at a burst start
  logic [BeatBits-1:0] hold_q;
  logic [    CntW-1:0] src_left;
  logic [    CntW-1:0] dst_left;
  logic [        31:0] addr;
  logic                need_in;
  logic                emit;
  logic                out_space;
  logic                step;
  logic                row_end;

  // At a row's first step the counters come from the row itself.
  assign src_left = first_q ? row_i.src_beats : src_left_q;
  assign dst_left = first_q ? row_i.dst_beats : dst_left_q;
  assign addr = first_q ? row_i.dst_addr : addr_q;
  assign need_in = (src_left != '0);
  assign emit = !(first_q && !row_i.lead);
  assign out_space = !out_valid_o || out_ready_i;
  assign step        = row_valid_i && (!need_in || in_valid_i) && out_space && !stop_i &&
                       !(hold_later_i && (row_i.seq != cur_seq_i));
  assign row_end = step && emit && (dst_left == CntW'(1));
  assign row_ready_o = row_end;
  assign in_ready_o = step && need_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_row_state
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (flush_i) begin
      first_q <= 1'b1;
    end else if (step) begin
      first_q <= row_end;
    end
  end

  always_ff @(posedge clk_i) begin : proc_row_data
    if (step) begin
      src_left_q <= need_in ? src_left - CntW'(1) : src_left;
      dst_left_q <= emit ? dst_left - CntW'(1) : dst_left;
      addr_q     <= emit ? addr + (32'd1 << Lb) : addr;
      if (need_in) begin
        hold_q <= in_data_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Shift, strobes, burst marks
  // ---------------------------------------------------------------------------------------------

  logic [2*BeatBits-9:0] window;
  logic [  BeatBits-1:0] shifted;
  logic [ BeatBytes-1:0] strb;
  logic [ BeatBytes-1:0] first_mask;
  logic [ BeatBytes-1:0] last_mask;
  logic                  first_beat;  // destination beat 0 of the row
  logic [           4:0] to_page;
  logic [           4:0] burst_beats;
  logic                  burst_start;

  // A flush step takes no beat: the bytes it would contribute are beyond the row's end and are
  // strobed off, so zeros are used instead of the FIFO's stale head.
  assign window      = {(need_in ? in_data_i : '0), hold_q[BeatBits-1:8]};
  assign shifted     = BeatBits'(window >> (8 * row_i.shift_m1[Lb-1:0]));

  assign first_beat  = (dst_left == row_i.dst_beats);
  assign first_mask  = {BeatBytes{1'b1}} << row_i.first_off[Lb-1:0];
  assign last_mask   = {BeatBytes{1'b1}} >> (Lb'(BeatBytes - 1) - row_i.last_off[Lb-1:0]);
  assign strb        = (first_beat ? first_mask : '1) & ((dst_left == CntW'(1)) ? last_mask : '1);

  // Bursts restart at every row; burst_left_q is 0 at a row's first emitted beat.
  assign burst_start = first_beat || (burst_left_q == '0);
  assign to_page     = (&addr[11:Lb+4]) ? (5'd16 - 5'(addr[Lb+3:Lb])) : 5'd16;
  assign burst_beats = (dst_left < CntW'(to_page)) ? 5'(dst_left) : to_page;

  logic               out_valid_q;
  logic               out_first_q;
  logic [LenBits-1:0] out_len_q;
  logic               out_last_q;
  logic [SeqBits-1:0] out_seq_q;
  logic               out_desc_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_out_state
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (out_space) begin
      out_valid_q <= step && emit;
    end
  end

  always_ff @(posedge clk_i) begin : proc_out_data
    if (step && emit) begin
      out_data_o   <= shifted;
      out_strb_o   <= strb;
      out_addr_o   <= addr;
      out_first_q  <= burst_start;
      out_len_q    <= LenBits'(burst_beats - 5'd1);
      out_last_q   <= burst_start ? (burst_beats == 5'd1) : (burst_left_q == 5'd1);
      out_seq_q    <= row_i.seq;
      out_desc_last_q <= row_i.desc_last && (dst_left == CntW'(1));
      burst_left_q <= burst_start ? burst_beats - 5'd1 : burst_left_q - 5'd1;
    end
  end

  assign out_valid_o     = out_valid_q;
  assign out_first_o     = out_first_q;
  assign out_len_o       = out_len_q;
  assign out_last_o      = out_last_q;
  assign out_seq_o       = out_seq_q;
  assign out_desc_last_o = out_desc_last_q;
  assign idle_o          = first_q && !out_valid_q;

  // The upper offset bits are 0 for beats narrower than 16 bytes.
  logic unused_row_bits;
  assign unused_row_bits = ^{row_i.shift_m1, row_i.first_off, row_i.last_off, hold_q[7:0]};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
    out_data_o
  ) && $stable(
    out_strb_o
  ) && $stable(
    out_addr_o
  ));
  every_source_beat_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_end |-> src_left <= CntW'(1));
  strobe_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step && emit |-> strb != '0);
  row_offsets_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_valid_i |-> (32'(row_i.shift_m1) < BeatBytes) && (32'(row_i.first_off) < BeatBytes) &&
    (32'(row_i.last_off) < BeatBytes));
`endif

endmodule
