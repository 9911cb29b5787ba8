// dl_l1_mshr: the refill MSHRs of dl_l1, their line buffers, the data-RAM writer and the fabric
// burst-source port. An MSHR is allocated by a missing lookup with the line, the victim way, the
// critical beat and its first waiter; later lookups to the same line join it (one waiter per
// core slot, each with its L0 tag) until its first R beat is accepted. Critical beat first: an
// INCR burst from the critical beat to the line's end, then, if that beat is not 0, one from
// beat 0 (same ID = MSHR index, so AXI keeps the order). First bursts before second bursts,
// lowest index first; AR valid and payload stable until ready. R is always ready: a beat is
// registered and presented as a fill in the next cycle (broadcast to the waiters, stored in the
// line buffer). The writer offers one received, unwritten beat per cycle (wr_go_i takes it); a
// write held back has priority in the next cycle. An MSHR with every beat written completes:
// the line is to be allocated unless the MSHR is dead (invalidated in flight) or a beat had an
// error; the MSHR is free in the next cycle.
// Latency: AR one cycle after allocation at the earliest; fill one cycle after the R beat; the
// fill beat can be written in its fill cycle; completion one cycle after the last write.
`include "dl_typedef.svh"

module dl_l1_mshr #(
  parameter dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter type             src_req_t  = logic,
  parameter type             src_resp_t = logic,
  // derived, not to be set
  parameter int unsigned     Mshrs      = Cfg.L1Mshrs,
  parameter int unsigned     MshrBits   = (Mshrs > 1) ? $clog2(Mshrs) : 1,
  parameter int unsigned     Ways       = Cfg.L1Ways,
  parameter int unsigned     WayBits    = $clog2(Ways),
  parameter int unsigned     LineBits   = 32 - dl_icache_pkg::LineOffBits,
  parameter int unsigned     LineBeats  = dl_pkg::dl_line_beats(Cfg),
  parameter int unsigned     BeatBits   = (LineBeats > 1) ? $clog2(LineBeats) : 1,
  parameter int unsigned     NumSlots   = Cfg.NumCores
) (
  // clock and reset
  input logic clk_i,
  input logic rst_ni,
  // invalidate: every MSHR in flight becomes dead
  input logic inval_i,
  // allocation by a missing lookup
  input logic alloc_i,
  input logic [LineBits-1:0] alloc_line_i,
  input logic [WayBits-1:0] alloc_way_i,
  input logic [NumSlots-1:0] alloc_slot_i,  // one-hot
  input logic [dl_icache_pkg::L0TagBits-1:0] alloc_tag_i,
  input logic [BeatBits-1:0] alloc_crit_i,  // the beat of the allocating request's block
  // a lookup joining an MSHR
  input logic join_i,
  input logic [MshrBits-1:0] join_idx_i,
  input logic [NumSlots-1:0] join_slot_i,  // one-hot
  input logic [dl_icache_pkg::L0TagBits-1:0] join_tag_i,
  // state seen by the lookup
  output logic free_ok_o,
  output logic [MshrBits-1:0] free_idx_o,
  output logic [Mshrs-1:0] valid_o,
  output logic [Mshrs-1:0] live_o,  // valid and not dead
  output logic [Mshrs-1:0] started_o,  // first beat accepted
  output logic [Mshrs-1:0] starting_o,  // a beat accepted in this cycle
  output logic [Mshrs-1:0][LineBits-1:0] line_o,
  output logic [Mshrs-1:0][WayBits-1:0] way_o,
  output logic [Mshrs-1:0][NumSlots-1:0] waiters_o,
  // the R beat of this cycle: the waiters that its fill will answer next cycle
  output logic [NumSlots-1:0] r_waiters_o,
  // fill: one registered R beat per cycle, broadcast to the MSHR's waiters
  output logic fill_valid_o,
  output logic [BeatBits-1:0] fill_beat_o,
  output logic [Cfg.MstDataBits-1:0] fill_data_o,
  output logic fill_err_o,
  output logic [NumSlots-1:0] fill_waiters_o,
  output logic [NumSlots-1:0][dl_icache_pkg::L0TagBits-1:0] fill_tags_o,
  // data-RAM write of one refill beat
  output logic wr_valid_o,
  output logic wr_prio_o,  // held back in the previous cycle: must go now
  output logic [WayBits-1:0] wr_way_o,
  output logic [LineBits-1:0] wr_line_o,
  output logic [BeatBits-1:0] wr_beat_o,
  output logic [Cfg.MstDataBits-1:0] wr_data_o,
  input logic wr_go_i,
  // completion: every beat written, the MSHR is free next cycle
  output logic done_o,
  output logic done_allocate_o,  // keep the line: set its valid bit
  output logic [LineBits-1:0] done_line_o,
  output logic [WayBits-1:0] done_way_o,
  // fabric burst source
  input logic [Cfg.AxiAddrBits-32:0] fabric_upper_bits_i,
  output src_req_t src_req_o,
  input src_resp_t src_resp_i
);

  localparam int unsigned TagW = dl_icache_pkg::L0TagBits;
  localparam int unsigned SizeCode = $clog2(Cfg.MstDataBits / 8);
  localparam int unsigned DataBits = Cfg.MstDataBits;
  // byte offset inside a beat
  localparam int unsigned BeatOffBits = dl_icache_pkg::LineOffBits - BeatBits;

  if ((2 ** BeatBits != LineBeats) || (LineBeats * DataBits != 256)) begin : gen_beat_check
    $fatal(1, "dl_l1_mshr: a line must be a power of two of master beats, 32 bytes in all");
  end

  if ((Mshrs < 1) || (Mshrs > (2 ** (dl_pkg::FabSrcIdBits - 1)))) begin : gen_mshr_check
    $fatal(1, "dl_l1_mshr: the MSHR index must fit the local AXI ID below its top bit");
  end

  logic [Mshrs-1:0] valid_q;
  logic [Mshrs-1:0] dead_q;
  logic [Mshrs-1:0] started_q;
  logic [Mshrs-1:0] err_q;
  logic [Mshrs-1:0] ar1_pend_q;  // the first burst (from the critical beat) waits to issue
  logic [Mshrs-1:0] ar2_pend_q;  // the second burst (from beat 0) waits to issue
  logic [Mshrs-1:0][BeatBits-1:0] beats_q;  // beats received
  logic [Mshrs-1:0][BeatBits-1:0] crit_q;
  logic [Mshrs-1:0][LineBeats-1:0] recv_q;  // line buffer: beat received
  logic [Mshrs-1:0][LineBeats-1:0] written_q;  // line buffer: beat written to the data RAM
  logic [Mshrs-1:0][LineBeats-1:0][DataBits-1:0] buf_q;
  logic [Mshrs-1:0][LineBits-1:0] line_q;
  logic [Mshrs-1:0][WayBits-1:0] way_q;
  logic [Mshrs-1:0][NumSlots-1:0] waiters_q;
  logic [Mshrs-1:0][NumSlots-1:0][TagW-1:0] wtag_q;

  logic ar_valid_q;
  logic [MshrBits-1:0] ar_idx_q;
  logic [Cfg.AxiAddrBits-1:0] ar_addr_q;
  logic [BeatBits-1:0] ar_len_q;

  logic fill_q;
  logic [MshrBits-1:0] fill_idx_q;
  logic [Cfg.MstDataBits-1:0] fill_data_q;
  logic fill_err_q;
  logic fill_rlast_q;  // R last, checked against the count
  logic wr_prio_q;  // a write was held back in the previous cycle

  // ---------------------------------------------------------------------------------------------
  // Free MSHR, AR selection
  // ---------------------------------------------------------------------------------------------

  logic r_hs;
  logic [MshrBits-1:0] r_idx;
  logic [BeatBits-1:0] fill_beat;
  logic ar_load;
  logic [MshrBits-1:0] ar_next_idx;
  logic ar_next_ok;
  logic ar_next_first;  // the chosen burst is a first burst
  logic [Mshrs-1:0] ar2_ready;  // second burst that may issue: its first has left the register
  logic [Mshrs-1:0][LineBeats-1:0] wr_cand;
  logic [MshrBits-1:0] wr_idx;
  logic [BeatBits-1:0] wr_beat;
  logic wr_from_fill;  // the write takes the beat of this cycle's fill
  logic [Mshrs-1:0] complete;
  logic [MshrBits-1:0] done_idx;

  always_comb begin : free_search
    free_ok_o  = 1'b0;
    free_idx_o = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (!valid_q[m]) begin
        free_ok_o  = 1'b1;
        free_idx_o = MshrBits'(m);
      end
    end
  end

  assign ar2_ready = ar2_pend_q & ~ar1_pend_q;

  // First bursts carry the critical beats, so they go before every second burst.
  always_comb begin : ar_search
    ar_next_ok    = 1'b0;
    ar_next_first = 1'b0;
    ar_next_idx   = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (ar2_ready[m]) begin
        ar_next_ok  = 1'b1;
        ar_next_idx = MshrBits'(m);
      end
    end
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (ar1_pend_q[m]) begin
        ar_next_ok    = 1'b1;
        ar_next_first = 1'b1;
        ar_next_idx   = MshrBits'(m);
      end
    end
  end

  assign ar_load = ar_next_ok && (!ar_valid_q || src_resp_i.ar_ready);

  assign r_hs = src_resp_i.r_valid;  // r_ready is always 1
  assign r_idx = MshrBits'(src_resp_i.r.id);

  // The k-th beat received is beat crit + k of the line (modulo LineBeats).
  assign fill_beat = crit_q[fill_idx_q] + beats_q[fill_idx_q];

  // ---------------------------------------------------------------------------------------------
  // Data-RAM writer: the lowest MSHR with a received, unwritten beat (or this cycle's fill beat),
  // its lowest such beat. The choice uses registers only, so it does not wait for the R channel.
  // ---------------------------------------------------------------------------------------------

  always_comb begin : write_candidates
    for (int unsigned m = 0; m < Mshrs; m++) begin
      for (int unsigned b = 0; b < LineBeats; b++) begin
        wr_cand[m][b] = valid_q[m] && ((recv_q[m][b] && !written_q[m][b]) ||
                        (fill_q && (fill_idx_q == MshrBits'(m)) && (fill_beat == BeatBits'(b))));
      end
    end
  end

  always_comb begin : write_choice
    wr_valid_o = 1'b0;
    wr_idx     = '0;
    wr_beat    = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (|wr_cand[m]) begin
        wr_valid_o = 1'b1;
        wr_idx     = MshrBits'(m);
        for (int b = LineBeats - 1; b >= 0; b--) begin
          if (wr_cand[m][b]) begin
            wr_beat = BeatBits'(b);
          end
        end
      end
    end
  end

  assign wr_from_fill = !recv_q[wr_idx][wr_beat];
  assign wr_prio_o    = wr_prio_q;
  assign wr_way_o     = way_q[wr_idx];
  assign wr_line_o    = line_q[wr_idx];
  assign wr_beat_o    = wr_beat;
  assign wr_data_o    = wr_from_fill ? fill_data_q : buf_q[wr_idx][wr_beat];

  // Completion: every beat written (registers only); one write per cycle, so at most one MSHR
  // completes in a cycle.
  always_comb begin : completion
    for (int unsigned m = 0; m < Mshrs; m++) begin
      complete[m] = valid_q[m] && (&written_q[m]);
    end
  end

  dl_onehot_to_bin #(
    .Width(Mshrs)
  ) u_done_idx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .onehot_i(complete),
    .bin_o   (done_idx)
  );

  assign done_o          = |complete;
  assign done_allocate_o = done_o && !dead_q[done_idx] && !err_q[done_idx];
  assign done_line_o     = line_q[done_idx];
  assign done_way_o      = way_q[done_idx];

  // ---------------------------------------------------------------------------------------------
  // MSHR state
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : mshr_ctrl_regs
    if (!rst_ni) begin
      valid_q    <= '0;
      dead_q     <= '0;
      started_q  <= '0;
      err_q      <= '0;
      ar1_pend_q <= '0;
      ar2_pend_q <= '0;
      beats_q    <= '0;
      waiters_q  <= '0;
      recv_q     <= '0;
      written_q  <= '0;
    end else begin
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (alloc_i && (free_idx_o == MshrBits'(m))) begin
          valid_q[m]    <= 1'b1;
          dead_q[m]     <= inval_i;
          started_q[m]  <= 1'b0;
          err_q[m]      <= 1'b0;
          ar1_pend_q[m] <= 1'b1;
          ar2_pend_q[m] <= (alloc_crit_i != '0);
          beats_q[m]    <= '0;
          waiters_q[m]  <= alloc_slot_i;
          recv_q[m]     <= '0;
          written_q[m]  <= '0;
        end else begin
          if (inval_i) begin
            dead_q[m] <= 1'b1;
          end
          if (join_i && (join_idx_i == MshrBits'(m))) begin
            waiters_q[m] <= waiters_q[m] | join_slot_i;
          end
          if (ar_load && (ar_next_idx == MshrBits'(m))) begin
            if (ar_next_first) begin
              ar1_pend_q[m] <= 1'b0;
            end else begin
              ar2_pend_q[m] <= 1'b0;
            end
          end
          if (r_hs && (r_idx == MshrBits'(m))) begin
            started_q[m] <= 1'b1;
          end
          if (fill_q && (fill_idx_q == MshrBits'(m))) begin
            beats_q[m]           <= beats_q[m] + 1'b1;
            err_q[m]             <= err_q[m] | fill_err_q;
            recv_q[m][fill_beat] <= 1'b1;
          end
          if (wr_go_i && (wr_idx == MshrBits'(m))) begin
            written_q[m][wr_beat] <= 1'b1;
          end
          if (complete[m]) begin
            valid_q[m] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : write_prio_reg
    if (!rst_ni) begin
      wr_prio_q <= 1'b0;
    end else begin
      wr_prio_q <= wr_valid_o && !wr_go_i;
    end
  end

  always_ff @(posedge clk_i) begin : mshr_payload_regs
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (alloc_i && (free_idx_o == MshrBits'(m))) begin
        line_q[m] <= alloc_line_i;
        way_q[m]  <= alloc_way_i;
        crit_q[m] <= alloc_crit_i;
        for (int unsigned s = 0; s < NumSlots; s++) begin
          if (alloc_slot_i[s]) begin
            wtag_q[m][s] <= alloc_tag_i;
          end
        end
      end else if (join_i && (join_idx_i == MshrBits'(m))) begin
        for (int unsigned s = 0; s < NumSlots; s++) begin
          if (join_slot_i[s]) begin
            wtag_q[m][s] <= join_tag_i;
          end
        end
      end
    end
  end

  // Line buffers: every fill beat is stored; the writer takes it from here if it was not
  // written in its fill cycle.
  always_ff @(posedge clk_i) begin : line_buffer_regs
    for (int unsigned m = 0; m < Mshrs; m++) begin
      for (int unsigned b = 0; b < LineBeats; b++) begin
        if (fill_q && (fill_idx_q == MshrBits'(m)) && (fill_beat == BeatBits'(b))) begin
          buf_q[m][b] <= fill_data_q;
        end
      end
    end
  end

  assign valid_o   = valid_q;
  assign live_o    = valid_q & ~dead_q;
  assign started_o = started_q;
  always_comb begin : beat_now
    for (int unsigned m = 0; m < Mshrs; m++) begin
      starting_o[m] = r_hs && (r_idx == MshrBits'(m));
    end
  end
  assign line_o    = line_q;
  assign way_o     = way_q;
  assign waiters_o = waiters_q;

  // ---------------------------------------------------------------------------------------------
  // AR channel
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : ar_ctrl_regs
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
      end else if (src_resp_i.ar_ready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  // A first burst starts at the critical beat and runs to the line's end; a second one covers
  // beats 0 to crit - 1. Both stay inside the line, so neither crosses 4 KiB.
  always_ff @(posedge clk_i) begin : ar_payload_regs
    if (ar_load) begin
      ar_idx_q <= ar_next_idx;
      if (ar_next_first) begin
        ar_addr_q <= {
          fabric_upper_bits_i,
          line_q[ar_next_idx][LineBits-2:0],
          crit_q[ar_next_idx],
          {BeatOffBits{1'b0}}
        };
        ar_len_q <= BeatBits'(LineBeats - 1) - crit_q[ar_next_idx];
      end else begin
        ar_addr_q <= {
          fabric_upper_bits_i, line_q[ar_next_idx][LineBits-2:0], {dl_icache_pkg::LineOffBits{1'b0}}
        };
        ar_len_q <= crit_q[ar_next_idx] - 1'b1;
      end
    end
  end

  always_comb begin : source_request
    src_req_o          = '0;
    src_req_o.ar_valid = ar_valid_q;
    src_req_o.ar.id    = dl_pkg::FabSrcIdBits'(ar_idx_q);
    src_req_o.ar.addr  = ar_addr_q;
    src_req_o.ar.len   = 8'(ar_len_q);
    src_req_o.ar.size  = 3'(SizeCode);
    src_req_o.ar.burst = `DL_AXI_BURST_INCR;
    src_req_o.ar.cache = 4'b0010;  // normal non-cacheable, modifiable
    src_req_o.ar.prot  = 3'b100;  // instruction, secure, unprivileged
    src_req_o.r_ready  = 1'b1;
    src_req_o.b_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // R channel: register the beat, present it as a fill in the next cycle
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : fill_ctrl_regs
    if (!rst_ni) begin
      fill_q <= 1'b0;
    end else begin
      fill_q <= r_hs;
    end
  end

  always_ff @(posedge clk_i) begin : fill_payload_regs
    if (r_hs) begin
      fill_idx_q   <= r_idx;
      fill_data_q  <= src_resp_i.r.data;
      fill_err_q   <= src_resp_i.r.resp[1];
      fill_rlast_q <= src_resp_i.r.last;
    end
  end

  // No lookup joins an MSHR in the cycle its beat is accepted (starting_o), so the waiters of
  // the beat accepted now are those its fill answers in the next cycle.
  assign r_waiters_o    = r_hs ? waiters_q[r_idx] : '0;
  assign fill_valid_o   = fill_q;
  assign fill_beat_o    = fill_beat;
  assign fill_data_o    = fill_data_q;
  assign fill_err_o     = fill_err_q;
  assign fill_waiters_o = fill_q ? waiters_q[fill_idx_q] : '0;
  assign fill_tags_o    = wtag_q[fill_idx_q];

  // Write channels and the rest of the response are unused: the L1 only reads.
  // verilator lint_off UNUSED
  logic unused_resp;
  assign unused_resp = ^{src_resp_i.aw_ready, src_resp_i.w_ready, src_resp_i.b_valid,
                         src_resp_i.b, src_resp_i.r.user, src_resp_i.r.id, src_resp_i.r.resp[0],
                         fill_rlast_q};
  // verilator lint_on UNUSED

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    src_req_o.ar_valid && !src_resp_i.ar_ready |=> src_req_o.ar_valid && $stable(
    src_req_o.ar
  ));
  // Every burst stays inside its line (and so inside its 4 KiB page).
  ar_in_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    src_req_o.ar_valid |-> 6'(src_req_o.ar.addr[dl_icache_pkg::LineOffBits-1:0]) +
    ((6'(src_req_o.ar.len) + 6'd1) << SizeCode) <= 6'd32);
  ar_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    src_req_o.ar_valid |-> 13'(src_req_o.ar.addr[11:0]) + ((13'(src_req_o.ar.len) + 13'd1) <<
    SizeCode) <= 13'h1000);
  // A second burst only after the first has left the AR register.
  ar2_after_ar1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_load && !ar_next_first |-> !ar1_pend_q[ar_next_idx] && ar2_pend_q[ar_next_idx]);
  r_for_waiting_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_hs |-> valid_q[r_idx] && !ar1_pend_q[r_idx] && (int'(src_resp_i.r.id) < Mshrs));
  // R last ends each burst: after the first burst's last beat (the line's last beat) and after
  // the line's LineBeats-th beat.
  r_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_q |-> fill_rlast_q == ((fill_beat == BeatBits'(LineBeats - 1)) ||
    (beats_q[fill_idx_q] == BeatBits'(LineBeats - 1))));
  fill_beat_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_q |-> valid_q[fill_idx_q] && !recv_q[fill_idx_q][fill_beat]);
  // The writer writes only a received (or arriving), unwritten beat.
  write_unwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_go_i |-> wr_valid_o && !written_q[wr_idx][wr_beat] && (recv_q[wr_idx][wr_beat] ||
    (fill_q && (fill_idx_q == wr_idx) && (fill_beat == wr_beat))));
  write_prio_goes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o && wr_prio_q |-> wr_go_i);
  // Completion needs every beat received, and the line's last beat at least a cycle ago.
  complete_all_received :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |-> (&recv_q[done_idx]) && !(fill_q && (fill_idx_q == done_idx)));
  alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_ok_o && $onehot(
    alloc_slot_i
  ));
  join_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    join_i |-> valid_q[join_idx_i] && !dead_q[join_idx_i] && !started_q[join_idx_i] &&
    $onehot(
    join_slot_i
  ) && ((waiters_q[join_idx_i] & join_slot_i) == '0));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
