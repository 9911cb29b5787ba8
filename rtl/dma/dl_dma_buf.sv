// dl_dma_buf: reorder buffer of one DMA channel. A ring of DmaBursts x 16 beats of MstDataBits
// in a dl_ram_1r1w, allocated per burst in the order the read side forms its bursts: a burst of
// n beats takes the next n ring positions and the next read ID in turn (a ring of DmaBursts IDs,
// at most BurstsPerId bursts outstanding on each). Read data (AXI R beats, or assembled
// scratchpad read beats) belongs to the oldest burst of its ID and is written at that burst's
// next position, in any order across IDs; a written flag per beat marks it present. The
// read-out takes the ring in order, one RAM read per cycle while the 4-entry output FIFO has
// room for it counting the read in flight; every beat read gives one beat of credit back. Each
// queued burst keeps its descriptor's sequence number; wr_seq_o is that of the burst written now.
// Latency: a beat written at edge t can be read in cycle t + 1 and is at the output FIFO's head
// in cycle t + 3. Handshakes: allocation only within the credit (alloc_free_o beats and
// alloc_id_ok_o, from registers); writes have no ready (their room is allocated); output
// valid/ready. stop_i stops the read-out; flush_i empties the buffer.
module dl_dma_buf #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     BeatBits = Cfg.MstDataBits
) (
  // clock and reset
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // channel control
  input  logic                               stop_i,
  input  logic                               flush_i,
  // allocation by the read side: the next burst's ID, the credit, the allocated burst
  output logic [   dl_dma_pkg::SlotBits-1:0] alloc_id_o,
  output logic                               alloc_id_ok_o,  // the ID can take one more burst
  output logic [dl_dma_pkg::BufFreeBits-1:0] alloc_free_o,   // free beats
  input  logic                               alloc_valid_i,
  input  logic [    dl_dma_pkg::LenBits-1:0] alloc_len_i,
  input  logic [    dl_dma_pkg::SeqBits-1:0] alloc_seq_i,
  // read data in
  input  logic                               wr_valid_i,
  input  logic [   dl_dma_pkg::SlotBits-1:0] wr_id_i,
  input  logic [               BeatBits-1:0] wr_data_i,
  output logic [    dl_dma_pkg::SeqBits-1:0] wr_seq_o,       // sequence number of wr_id_i's burst
  // in-order beats out
  output logic                               out_valid_o,
  output logic [               BeatBits-1:0] out_data_o,
  input  logic                               out_ready_i,
  // state
  output logic                               idle_o
);

  import dl_dma_pkg::*;

  localparam int unsigned Ids = Cfg.DmaBursts;
  localparam int unsigned Words = Ids * BurstBeats;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned QueueCntW = $clog2(BurstsPerId + 1);
  localparam int unsigned IdW = (Ids > 1) ? $clog2(Ids) : 1;

  // Two queue entries per ID (a one-bit head index); the free count holds Words.
  localparam bit CfgOk = dl_pkg::dl_cfg_valid(
    Cfg
  ) && (Ids <= MaxSlots) && (BurstsPerId == 2) && (Words < 2 ** BufFreeBits);

  if (!CfgOk) begin : gen_cfg_check
    $fatal(1, "dl_dma_buf: invalid configuration");
  end

  typedef logic [AddrW-1:0] pos_t;

  // Next ring position after p + n (n <= 16 < Words): one adder and one compare.
  function automatic pos_t ring_add(pos_t p, logic [4:0] n);
    logic [AddrW:0] sum;
    sum = (AddrW + 1)'(p) + (AddrW + 1)'(n);
    if (sum >= (AddrW + 1)'(Words)) begin
      sum = sum - (AddrW + 1)'(Words);
    end
    return AddrW'(sum);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Allocation: ring positions, credit, read IDs and their queues of outstanding bursts
  // ---------------------------------------------------------------------------------------------

  pos_t                                                 alloc_ptr_q;
  logic [BufFreeBits-1:0]                               free_q;
  logic [        IdW-1:0]                               id_ptr_q;
  // per ID: the bursts outstanding, oldest at the head (two entries: the head index is one bit)
  pos_t [        Ids-1:0][BurstsPerId-1:0]              queue_base_q;
  logic [        Ids-1:0][BurstsPerId-1:0][LenBits-1:0] queue_len_q;
  logic [        Ids-1:0][BurstsPerId-1:0][SeqBits-1:0] queue_seq_q;
  logic [        Ids-1:0]                               queue_head_q;
  logic [        Ids-1:0][  QueueCntW-1:0]              queue_count_q;
  logic [        Ids-1:0][    LenBits-1:0]              received_q;  // beats of the oldest burst
  logic                                                 alloc_tail;  // queue entry of the new burst
  logic [            4:0]                               alloc_beats;
  logic                                                 rd_go;

  assign alloc_id_o    = SlotBits'(id_ptr_q);
  assign alloc_id_ok_o = (queue_count_q[id_ptr_q] != QueueCntW'(BurstsPerId));
  assign alloc_free_o  = free_q;
  assign alloc_beats   = 5'(alloc_len_i) + 5'd1;
  assign alloc_tail    = queue_head_q[id_ptr_q] ^ (queue_count_q[id_ptr_q] != '0);

  // Writes: the beat belongs to the oldest burst of its ID.
  logic [    IdW-1:0] wr_id;
  logic               head;
  logic [LenBits-1:0] head_len;
  logic               wr_last;  // the oldest burst's last beat
  pos_t               wr_addr;

  // IDs above Ids - 1 are never used (asserted).
  assign wr_id    = IdW'(wr_id_i);
  assign head     = queue_head_q[wr_id];
  assign head_len = queue_len_q[wr_id][head];
  assign wr_last  = (received_q[wr_id] == head_len);
  assign wr_addr  = ring_add(queue_base_q[wr_id][head], 5'(received_q[wr_id]));
  assign wr_seq_o = queue_seq_q[wr_id][head];

  logic [Ids-1:0] queue_push;
  logic [Ids-1:0] queue_pop;

  always_comb begin : proc_queue_events
    for (int unsigned i = 0; i < Ids; i++) begin
      queue_push[i] = alloc_valid_i && (id_ptr_q == IdW'(i));
      queue_pop[i]  = wr_valid_i && wr_last && (wr_id == IdW'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_alloc
    if (!rst_ni) begin
      alloc_ptr_q   <= '0;
      free_q        <= BufFreeBits'(Words);
      id_ptr_q      <= '0;
      queue_head_q  <= '0;
      queue_count_q <= '0;
      received_q    <= '0;
    end else if (flush_i) begin
      alloc_ptr_q   <= '0;
      free_q        <= BufFreeBits'(Words);
      id_ptr_q      <= '0;
      queue_head_q  <= '0;
      queue_count_q <= '0;
      received_q    <= '0;
    end else begin
      free_q <= free_q - (alloc_valid_i ? BufFreeBits'(alloc_beats) : '0) + BufFreeBits'(rd_go);
      if (alloc_valid_i) begin
        alloc_ptr_q <= ring_add(alloc_ptr_q, alloc_beats);
        id_ptr_q    <= (id_ptr_q == IdW'(Ids - 1)) ? '0 : id_ptr_q + IdW'(1);
      end
      for (int unsigned i = 0; i < Ids; i++) begin
        queue_count_q[i] <= queue_count_q[i] + QueueCntW'(queue_push[i]) - QueueCntW'(queue_pop[i]);
        if (queue_pop[i]) begin
          queue_head_q[i] <= !queue_head_q[i];
        end
        if (wr_valid_i && (wr_id == IdW'(i))) begin
          received_q[i] <= wr_last ? '0 : received_q[i] + LenBits'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_queue_data
    if (alloc_valid_i) begin
      queue_base_q[id_ptr_q][alloc_tail] <= alloc_ptr_q;
      queue_len_q[id_ptr_q][alloc_tail]  <= alloc_len_i;
      queue_seq_q[id_ptr_q][alloc_tail]  <= alloc_seq_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Written flags, in-order read-out
  // ---------------------------------------------------------------------------------------------

  logic [Words-1:0] written_q;
  pos_t             rd_ptr_q;
  logic             inflight_q;  // a RAM read whose data enters the FIFO now
  logic [      2:0] out_usage;

  assign rd_go = written_q[rd_ptr_q] && !stop_i && ((out_usage + 3'(inflight_q)) < 3'(OutDepth));

  // A position is written only after its allocation, which follows its read-out: a flag is never
  // set and cleared in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_readout
    if (!rst_ni) begin
      written_q  <= '0;
      rd_ptr_q   <= '0;
      inflight_q <= 1'b0;
    end else if (flush_i) begin
      written_q  <= '0;
      rd_ptr_q   <= '0;
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= rd_go;
      if (rd_go) begin
        rd_ptr_q <= ring_add(rd_ptr_q, 5'd1);
      end
      for (int unsigned w = 0; w < Words; w++) begin
        if (wr_valid_i && (wr_addr == pos_t'(w))) begin
          written_q[w] <= 1'b1;
        end else if (rd_go && (rd_ptr_q == pos_t'(w))) begin
          written_q[w] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Storage and output FIFO
  // ---------------------------------------------------------------------------------------------

  logic [BeatBits-1:0] ram_rdata;
  logic                out_push_ready;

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
    .rd_addr_i(rd_ptr_q),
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

  assign idle_o = (free_q == BufFreeBits'(Words)) && !inflight_q && (out_usage == '0);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  alloc_within_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> alloc_id_ok_o && (BufFreeBits'(alloc_beats) <= free_q));
  credit_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q <= BufFreeBits'(Words));
  write_to_outstanding_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> (int'(wr_id_i) < Ids) && (queue_count_q[wr_id] != '0));
  write_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> !written_q[wr_addr]);
  queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_count_q[id_ptr_q] <= QueueCntW'(BurstsPerId));
  read_only_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_go |-> free_q != BufFreeBits'(Words));
  out_never_full_at_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> out_push_ready);
`endif

endmodule
