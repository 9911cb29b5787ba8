// dl_dma_spm: scratchpad port engine shared by the DMA channels. Each cycle it accepts one beat
// from one channel, a write beat or a read beat, round-robin among the requests, urgent-class
// channels first, while every port FIFO has room (and, for a read, while fewer than RdBeats read
// beats are inside). Port p carries word p of every beat: a write beat puts a word op into the
// FIFO of each port whose word has a strobe; a read beat puts a read op into every port's FIFO
// and its tag into the read tag FIFO. Each port presents its FIFO head (from registers) and pops
// it on the grant; the grant's channel and kind are registered for the response one cycle later.
// Read data enters the port's read-data FIFO; when every port and the tag FIFO hold an entry the
// beat is assembled and delivered to its channel. Responses with err are errors of their
// channel. Per channel the engine counts its write ops and read beats inside (idle_o), and the
// write ops per parity of their descriptor's sequence number (wr_idle_o); write errors carry
// the sequence number.
// Latency: a beat accepted at edge t is presented at the ports in cycle t + 1; read data
// returns to the channel three cycles after the last grant at the earliest. Handshakes: channel
// beats valid/ready (ready combinational from the arbiter and registered FIFO state); scratchpad
// valid/gnt; assembled beats are valid only (the reorder buffer always has room).
module dl_dma_spm #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
  parameter  type             spm_req_t = dl_pkg::dl_spm_req_t,
  parameter  type             spm_rsp_t = dl_pkg::dl_spm_rsp_t,
  localparam int unsigned     NumCh     = Cfg.DmaChannels,
  localparam int unsigned     Ports     = Cfg.DmaWordPorts,
  localparam int unsigned     BeatBits  = Cfg.MstDataBits,
  localparam int unsigned     BeatBytes = Cfg.MstDataBits / 8
) (
  // clock and reset
  input  logic                                                            clk_i,
  input  logic                                                            rst_ni,
  // per channel: class, write beats, read beats
  input  logic     [               NumCh-1:0][     dl_pkg::ClassBits-1:0] class_i,
  input  logic     [               NumCh-1:0]                             wr_valid_i,
  input  logic     [               NumCh-1:0][                      31:0] wr_addr_i,
  input  logic     [               NumCh-1:0][             BeatBytes-1:0] wr_strb_i,
  input  logic     [               NumCh-1:0][              BeatBits-1:0] wr_data_i,
  input  logic     [               NumCh-1:0][   dl_dma_pkg::SeqBits-1:0] wr_seq_i,
  output logic     [               NumCh-1:0]                             wr_ready_o,
  input  logic     [               NumCh-1:0]                             rd_valid_i,
  input  logic     [               NumCh-1:0][                      31:0] rd_addr_i,
  input  logic     [               NumCh-1:0][  dl_dma_pkg::SlotBits-1:0] rd_slot_i,
  input  logic     [               NumCh-1:0][   dl_dma_pkg::LenBits-1:0] rd_beat_i,
  output logic     [               NumCh-1:0]                             rd_ready_o,
  // assembled read beats (valid one-hot per channel, shared payload)
  output logic     [               NumCh-1:0]                             rdata_valid_o,
  output logic     [dl_dma_pkg::SlotBits-1:0]                             rdata_slot_o,
  output logic     [ dl_dma_pkg::LenBits-1:0]                             rdata_beat_o,
  output logic     [            BeatBits-1:0]                             rdata_o,
  // per channel: errors and idle; write errors per sequence number, write idle
  // per sequence parity
  output logic     [               NumCh-1:0][2**dl_dma_pkg::SeqBits-1:0] wr_err_o,
  output logic     [               NumCh-1:0]                             rd_err_o,
  output logic     [               NumCh-1:0]                             idle_o,
  output logic     [               NumCh-1:0][                       1:0] wr_idle_o,
  // scratchpad DMA word ports
  output logic     [               Ports-1:0]                             spm_req_valid_o,
  output spm_req_t [               Ports-1:0]                             spm_req_o,
  input  logic     [               Ports-1:0]                             spm_gnt_i,
  output logic     [               Ports-1:0]                             spm_cancel_o,
  input  logic     [               Ports-1:0]                             spm_rsp_valid_i,
  input  spm_rsp_t [               Ports-1:0]                             spm_rsp_i
);

  import dl_dma_pkg::*;

  localparam int unsigned NumReq = 2 * NumCh;  // write requests 0 .. NumCh-1, then reads
  localparam int unsigned ChBits = (NumCh > 1) ? $clog2(NumCh) : 1;
  localparam int unsigned ReqIdxBits = $clog2(NumReq);
  localparam int unsigned OpCntW = $clog2(Ports * (PortFifoDepth + 2) + 1);
  localparam int unsigned RdCntW = $clog2(RdBeats + 1);

  if (!dl_pkg::dl_cfg_valid(Cfg) || (Ports * 32 != BeatBits)) begin : gen_cfg_check
    $fatal(1, "dl_dma_spm: the word ports must cover one beat");
  end

  typedef logic [ChBits-1:0] ch_t;

  // One word op of a port FIFO: the scratchpad request, its channel, kind and (writes) the
  // sequence number of its descriptor.
  typedef struct packed {
    spm_req_t           req;
    ch_t                ch;
    logic               read;
    logic [SeqBits-1:0] seq;
  } op_t;

  typedef struct packed {
    ch_t                 ch;
    logic [SlotBits-1:0] slot;
    logic [LenBits-1:0]  beat;
  } rd_tag_t;

  // ---------------------------------------------------------------------------------------------
  // Arbitration among the channels' beats
  // ---------------------------------------------------------------------------------------------

  logic [     Ports-1:0] port_ready;  // room in every port FIFO (registered state)
  logic                  ports_ready;
  logic                  tag_ready;
  logic [    RdCntW-1:0] rd_inside_q;
  logic                  rd_room;
  logic [    NumReq-1:0] req;
  logic [    NumReq-1:0] urgent;
  logic [    NumReq-1:0] req_masked;
  logic [    NumReq-1:0] gnt;
  logic [ReqIdxBits-1:0] gnt_idx;
  logic                  gnt_valid;
  logic                  accept;
  logic                  accept_read;
  ch_t                   accept_ch;

  assign ports_ready = &port_ready;
  assign rd_room     = (rd_inside_q < RdCntW'(RdBeats)) && tag_ready;

  for (genvar c = 0; c < NumCh; c++) begin : gen_req
    assign req[c]          = wr_valid_i[c];
    assign req[NumCh+c]    = rd_valid_i[c] && rd_room;
    assign urgent[c]       = (class_i[c] == dl_pkg::ClassBits'(dl_pkg::UrgentClass));
    assign urgent[NumCh+c] = urgent[c];
  end

  assign req_masked = (|(req & urgent)) ? (req & urgent) : req;

  dl_rr_arb #(
    .NumReq   (NumReq),
    .LockGrant(1'b0)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_masked),
    .ready_i  (ports_ready),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx),
    .valid_o  (gnt_valid)
  );

  assign accept      = gnt_valid && ports_ready;
  assign accept_read = accept && (gnt_idx >= ReqIdxBits'(NumCh));
  assign accept_ch   = ch_t'(accept_read ? gnt_idx - ReqIdxBits'(NumCh) : gnt_idx);

  for (genvar c = 0; c < NumCh; c++) begin : gen_ready
    assign wr_ready_o[c] = gnt[c] && ports_ready;
    assign rd_ready_o[c] = gnt[NumCh+c] && ports_ready;
  end

  // Payload of the accepted beat: AND-OR by the one-hot grant.
  logic    [                 31:0] sel_addr;
  logic    [        BeatBytes-1:0] sel_strb;
  logic    [         BeatBits-1:0] sel_data;
  logic    [dl_pkg::ClassBits-1:0] sel_class;
  logic    [          SeqBits-1:0] sel_seq;
  rd_tag_t                         sel_tag;

  always_comb begin : proc_select
    sel_addr  = '0;
    sel_strb  = '0;
    sel_data  = '0;
    sel_class = '0;
    sel_seq   = '0;
    sel_tag   = '0;
    for (int unsigned c = 0; c < NumCh; c++) begin
      if (gnt[c]) begin
        sel_addr |= wr_addr_i[c];
        sel_strb |= wr_strb_i[c];
        sel_data |= wr_data_i[c];
        sel_class |= class_i[c];
        sel_seq |= wr_seq_i[c];
      end
      if (gnt[NumCh+c]) begin
        sel_addr |= rd_addr_i[c];
        sel_strb |= '1;
        sel_class |= class_i[c];
        sel_tag.ch |= ch_t'(c);
        sel_tag.slot |= rd_slot_i[c];
        sel_tag.beat |= rd_beat_i[c];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Port FIFOs and responses
  // ---------------------------------------------------------------------------------------------

  logic [Ports-1:0]              op_push;
  op_t  [Ports-1:0]              op_in;
  op_t  [Ports-1:0]              op_head;
  logic [Ports-1:0]              op_head_valid;
  logic [Ports-1:0]              rsp_pend_q;
  ch_t  [Ports-1:0]              rsp_ch_q;
  logic [Ports-1:0]              rsp_read_q;
  logic [Ports-1:0][SeqBits-1:0] rsp_seq_q;
  logic [Ports-1:0]              rdata_ready;
  logic [Ports-1:0]              rdata_head_valid;
  logic [Ports-1:0][       31:0] rdata_head;
  logic                          assemble;

  for (genvar p = 0; p < Ports; p++) begin : gen_port
    logic [$clog2(PortFifoDepth+1)-1:0] op_usage;
    logic [      $clog2(RdBeats+1)-1:0] rdata_usage;

    always_comb begin : proc_op
      op_in[p]               = '0;
      op_in[p].req.req.addr  = {sel_addr[31:2], 2'b00} | (32'(p) << 2);
      op_in[p].req.req.we    = !accept_read;
      op_in[p].req.req.be    = sel_strb[4*p+:4];
      op_in[p].req.req.wdata = sel_data[32*p+:32];
      op_in[p].req.req.amo   = dl_pkg::AmoNone;
      op_in[p].req.qos_class = sel_class;
      op_in[p].ch            = accept_ch;
      op_in[p].read          = accept_read;
      op_in[p].seq           = accept_read ? '0 : sel_seq;
    end

    assign op_push[p] = accept && (accept_read || (sel_strb[4*p+:4] != '0));

    dl_fifo_sync #(
      .data_t     (op_t),
      .Depth      (PortFifoDepth),
      .FallThrough(1'b0)
    ) u_ops (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(op_push[p]),
      .push_ready_o(port_ready[p]),
      .push_data_i (op_in[p]),
      .pop_valid_o (op_head_valid[p]),
      .pop_ready_i (spm_gnt_i[p]),
      .pop_data_o  (op_head[p]),
      .usage_o     (op_usage)
    );

    assign spm_req_valid_o[p] = op_head_valid[p];
    assign spm_req_o[p]       = op_head[p].req;
    assign spm_cancel_o[p]    = 1'b0;

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_pend
      if (!rst_ni) begin
        rsp_pend_q[p] <= 1'b0;
      end else begin
        rsp_pend_q[p] <= spm_gnt_i[p] && op_head_valid[p];
      end
    end

    always_ff @(posedge clk_i) begin : proc_rsp_tag
      if (spm_gnt_i[p]) begin
        rsp_ch_q[p]   <= op_head[p].ch;
        rsp_read_q[p] <= op_head[p].read;
        rsp_seq_q[p]  <= op_head[p].seq;
      end
    end

    // Read data waits here until every port has the word of its beat. rd_inside_q < RdBeats
    // bounds the read beats inside, so the FIFO never overflows.
    dl_fifo_sync #(
      .data_t     (logic [31:0]),
      .Depth      (RdBeats),
      .FallThrough(1'b0)
    ) u_rdata (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rsp_pend_q[p] && rsp_read_q[p]),
      .push_ready_o(rdata_ready[p]),
      .push_data_i (spm_rsp_i[p].rdata),
      .pop_valid_o (rdata_head_valid[p]),
      .pop_ready_i (assemble),
      .pop_data_o  (rdata_head[p]),
      .usage_o     (rdata_usage)
    );

    // verilator lint_off UNUSEDSIGNAL
    // The FIFO fill levels serve only the assertions below.
    logic unused_usage;
    assign unused_usage = ^{op_usage, rdata_usage};
    // verilator lint_on UNUSEDSIGNAL
  end

  // ---------------------------------------------------------------------------------------------
  // Read-beat assembly
  // ---------------------------------------------------------------------------------------------

  logic    tag_valid;
  rd_tag_t tag_head;
  logic [$clog2(RdBeats+1)-1:0] tag_usage;

  dl_fifo_sync #(
    .data_t     (rd_tag_t),
    .Depth      (RdBeats),
    .FallThrough(1'b0)
  ) u_tags (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(accept_read),
    .push_ready_o(tag_ready),
    .push_data_i (sel_tag),
    .pop_valid_o (tag_valid),
    .pop_ready_i (assemble),
    .pop_data_o  (tag_head),
    .usage_o     (tag_usage)
  );

  assign assemble     = tag_valid && (&rdata_head_valid);
  assign rdata_slot_o = tag_head.slot;
  assign rdata_beat_o = tag_head.beat;
  assign rdata_o      = rdata_head;

  for (genvar c = 0; c < NumCh; c++) begin : gen_rdata_valid
    assign rdata_valid_o[c] = assemble && (tag_head.ch == ch_t'(c));
  end

  // ---------------------------------------------------------------------------------------------
  // Per-channel counts and errors
  // ---------------------------------------------------------------------------------------------

  // write ops accepted and not answered, per parity of their sequence number
  logic [NumCh-1:0][1:0][OpCntW-1:0] ops_q;
  logic [NumCh-1:0][RdCntW-1:0] rd_beats_q;  // read beats accepted and not yet assembled
  logic [OpCntW-1:0] accept_ops;

  always_comb begin : proc_accept_ops
    accept_ops = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      accept_ops += OpCntW'(op_push[p]);
    end
  end

  always_comb begin : proc_errors
    wr_err_o = '0;
    rd_err_o = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      if (rsp_pend_q[p] && spm_rsp_i[p].err) begin
        if (rsp_read_q[p]) begin
          rd_err_o[rsp_ch_q[p]] = 1'b1;
        end else begin
          wr_err_o[rsp_ch_q[p]][rsp_seq_q[p]] = 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCh; c++) begin : gen_count
    logic [1:0][OpCntW-1:0] done_ops;

    always_comb begin : proc_done_ops
      done_ops = '0;
      for (int unsigned p = 0; p < Ports; p++) begin
        if (rsp_pend_q[p] && !rsp_read_q[p] && (rsp_ch_q[p] == ch_t'(c))) begin
          done_ops[rsp_seq_q[p][0]] += OpCntW'(1);
        end
      end
    end

    for (genvar q = 0; q < 2; q++) begin : gen_seq
      always_ff @(posedge clk_i or negedge rst_ni) begin : proc_count
        if (!rst_ni) begin
          ops_q[c][q] <= '0;
        end else begin
          ops_q[c][q] <= ops_q[c][q] + ((accept && !accept_read && (accept_ch == ch_t'(c)) &&
                                         (sel_seq[0] == 1'(q))) ? accept_ops : '0) - done_ops[q];
        end
      end

      assign wr_idle_o[c][q] = (ops_q[c][q] == '0);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rd_count
      if (!rst_ni) begin
        rd_beats_q[c] <= '0;
      end else begin
        rd_beats_q[c] <= rd_beats_q[c] + RdCntW'(accept_read && (accept_ch == ch_t'(c))) -
                         RdCntW'(rdata_valid_o[c]);
      end
    end

    assign idle_o[c] = (ops_q[c] == '0) && (rd_beats_q[c] == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rd_inside
    if (!rst_ni) begin
      rd_inside_q <= '0;
    end else begin
      rd_inside_q <= rd_inside_q + RdCntW'(accept_read) - RdCntW'(assemble);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar p = 0; p < Ports; p++) begin : gen_port_assert
    req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_req_valid_o[p] && !spm_gnt_i[p] |=> spm_req_valid_o[p] && $stable(
      spm_req_o[p]
    ));
    rsp_after_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) spm_rsp_valid_i[p] == rsp_pend_q[p]);
    rdata_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_pend_q[p] && rsp_read_q[p] |-> rdata_ready[p]);
    rdata_matches_tags :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rdata_head_valid[p] |-> tag_valid);
  end
  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
  rd_inside_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_inside_q <= RdCntW'(RdBeats)) && (32'(tag_usage) == 32'(rd_inside_q)));
  read_beat_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> (sel_addr[$clog2(
    BeatBytes
  )-1:0] == '0));
`endif

endmodule
