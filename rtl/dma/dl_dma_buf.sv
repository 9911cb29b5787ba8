// dl_dma_buf: reorder buffer of one DMA channel. One region of 16 beats per burst slot in a
// dl_ram_1r1w (DmaBursts x 16 beats of MstDataBits). Read data (AXI R beats, or assembled
// scratchpad read beats) is written at {slot, beats received for the slot}, in any order across
// slots. The read-out takes the slots in allocation order and each slot's beats in order: the
// beat at the read pointer is available once its slot has received it. One RAM read per cycle
// while the 4-entry output FIFO has room for it, counting the read in flight; the slot is given
// back (free_o) when its last beat is read.
// Latency: a beat written at edge t can be read in cycle t + 1 and is at the output FIFO's head
// in cycle t + 3. Handshakes: write has no ready (room is reserved by slot allocation); output
// valid/ready. stop_i stops the read-out; flush_i empties the buffer.
module dl_dma_buf #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     BeatBits = Cfg.MstDataBits
) (
  // clock and reset
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // channel control
  input  logic                            stop_i,
  input  logic                            flush_i,
  // slot allocation (read side) and release
  input  logic                            alloc_valid_i,
  input  logic [dl_dma_pkg::SlotBits-1:0] alloc_slot_i,
  input  logic [ dl_dma_pkg::LenBits-1:0] alloc_len_i,
  output logic                            free_o,
  // read data in
  input  logic                            wr_valid_i,
  input  logic [dl_dma_pkg::SlotBits-1:0] wr_slot_i,
  input  logic [            BeatBits-1:0] wr_data_i,
  // in-order beats out
  output logic                            out_valid_o,
  output logic [            BeatBits-1:0] out_data_o,
  input  logic                            out_ready_i,
  // state
  output logic                            idle_o
);

  import dl_dma_pkg::*;

  localparam int unsigned Slots = Cfg.DmaBursts;
  localparam int unsigned Words = Slots * BurstBeats;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned SlotCntW = $clog2(Slots + 1);

  if (!dl_pkg::dl_cfg_valid(Cfg) || (Slots > MaxSlots)) begin : gen_cfg_check
    $fatal(1, "dl_dma_buf: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Slot bookkeeping
  // ---------------------------------------------------------------------------------------------

  logic [   Slots-1:0][LenBits-1:0] slot_len_q;  // beats - 1
  logic [   Slots-1:0][        4:0] received_q;  // beats written, 0 .. 16
  logic [SlotBits-1:0]              rd_slot_q;
  logic [ LenBits-1:0]              rd_beat_q;
  logic [SlotCntW-1:0]              allocated_q;
  logic                             inflight_q;  // a RAM read whose data enters the FIFO now
  logic [         2:0]              out_usage;
  logic                             avail;
  logic                             rd_go;
  logic                             slot_end;

  assign avail    = (allocated_q != '0) && (received_q[rd_slot_q] > 5'(rd_beat_q));
  assign rd_go    = avail && !stop_i && ((out_usage + 3'(inflight_q)) < 3'(OutDepth));
  assign slot_end = rd_go && (rd_beat_q == slot_len_q[rd_slot_q]);
  assign free_o   = slot_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_slots
    if (!rst_ni) begin
      received_q  <= '0;
      rd_slot_q   <= '0;
      rd_beat_q   <= '0;
      allocated_q <= '0;
      inflight_q  <= 1'b0;
    end else if (flush_i) begin
      received_q  <= '0;
      rd_slot_q   <= '0;
      rd_beat_q   <= '0;
      allocated_q <= '0;
      inflight_q  <= 1'b0;
    end else begin
      inflight_q  <= rd_go;
      allocated_q <= allocated_q + SlotCntW'(alloc_valid_i) - SlotCntW'(slot_end);
      // A slot's count returns to 0 when its last beat is read; it is not written again before
      // it is allocated again.
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slot_end && (rd_slot_q == SlotBits'(s))) begin
          received_q[s] <= '0;
        end else if (wr_valid_i && (wr_slot_i == SlotBits'(s))) begin
          received_q[s] <= received_q[s] + 5'd1;
        end
      end
      if (slot_end) begin
        rd_slot_q <= (rd_slot_q == SlotBits'(Slots - 1)) ? '0 : rd_slot_q + SlotBits'(1);
        rd_beat_q <= '0;
      end else if (rd_go) begin
        rd_beat_q <= rd_beat_q + LenBits'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_slot_len
    for (int unsigned s = 0; s < Slots; s++) begin
      if (alloc_valid_i && (alloc_slot_i == SlotBits'(s))) begin
        slot_len_q[s] <= alloc_len_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Storage and output FIFO
  // ---------------------------------------------------------------------------------------------

  logic [BeatBits-1:0] ram_rdata;
  logic [   AddrW-1:0] wr_addr;
  logic [   AddrW-1:0] rd_addr;
  logic                out_push_ready;

  // Slot s holds words 16 s .. 16 s + 15; with one slot the slot bits drop out.
  assign wr_addr = AddrW'({wr_slot_i, received_q[wr_slot_i][3:0]});
  assign rd_addr = AddrW'({rd_slot_q, rd_beat_q});

  dl_ram_1r1w #(
    .Words(Words),
    .Width(BeatBits)
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .wr_en_i  (wr_valid_i),
    .wr_addr_i(wr_addr),
    .wr_data_i(wr_data_i),
    .rd_en_i  (rd_go),
    .rd_addr_i(rd_addr),
    .rd_data_o(ram_rdata)
  );

  dl_fifo_sync #(
    .data_t     (logic [BeatBits-1:0]),
    .Depth      (OutDepth),
    .FallThrough(1'b0)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(inflight_q),
    .push_ready_o(out_push_ready),
    .push_data_i (ram_rdata),
    .pop_valid_o (out_valid_o),
    .pop_ready_i (out_ready_i),
    .pop_data_o  (out_data_o),
    .usage_o     (out_usage)
  );

  assign idle_o = (allocated_q == '0) && !inflight_q && (out_usage == '0);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [SlotBits-1:0] alloc_ptr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_alloc_model
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
    end else if (flush_i) begin
      alloc_ptr_q <= '0;
    end else if (alloc_valid_i) begin
      alloc_ptr_q <= (alloc_ptr_q == SlotBits'(Slots - 1)) ? '0 : alloc_ptr_q + SlotBits'(1);
    end
  end
  alloc_in_ring_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> (alloc_slot_i == alloc_ptr_q) && (allocated_q < SlotCntW'(Slots)));
  write_to_allocated_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> (int'(wr_slot_i) < Slots) && (allocated_q != '0) &&
    (received_q[wr_slot_i] <= 5'(slot_len_q[wr_slot_i])));
  out_never_full_at_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> out_push_ready);
`endif

endmodule
