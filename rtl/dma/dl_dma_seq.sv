// dl_dma_seq: descriptor sequencer of one DMA channel. Descriptor FIFO (pushed by the register
// target), replay register, push credits, completion FIFO, the channel state (Idle, Run, Drain,
// Done, DoneNext, Stopped, Discard: DMA document, Channel states and completion) and the two
// descriptors in flight (current and next: DMA document, Descriptor sequencing and overlap).
// Loads descriptors into the row generator with a sequence bit, attributes read and write
// errors to their descriptor by that bit, writes one completion entry per descriptor in push
// order, and stops, drains and flushes the channel's pipeline.
// Latency: a descriptor pushed at edge t can be loaded at edge t + 2; a completion entry is
// written in the cycle the write side reports the descriptor's writes answered (or in Done),
// its event pulse one cycle later. Handshakes: push and commands are single-cycle pulses (push
// only while push_ok_o); load_o is a pulse; desc_done_i is a pulse of the write side.
module dl_dma_seq #(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload
) (
  // clock and reset
  input logic clk_i,
  input logic rst_ni,
  // register target side
  input logic push_i,
  input dl_dma_pkg::desc_t push_desc_i,
  output logic push_ok_o,
  input logic push_refused_i,
  input logic cmd_abort_i,
  input logic cmd_restart_i,
  input logic cmd_clear_i,
  input logic done_pop_i,
  input dl_dma_pkg::chan_ctrl_t ctrl_i,
  output dl_dma_pkg::chan_status_t status_o,
  // row generator: load, and the state of the descriptor it holds
  output logic load_o,
  output dl_dma_pkg::desc_t load_desc_o,
  output logic [dl_dma_pkg::SeqBits-1:0] load_seq_o,
  input logic rows_done_i,
  input logic src_region_err_i,
  input logic dst_region_err_i,
  input dl_dma_pkg::side_kind_e src_kind_i,
  input dl_dma_pkg::side_kind_e dst_kind_i,
  // pipeline state, write completion, errors (R errors with their burst's sequence bit, scratchpad
  // write errors per sequence bit)
  input logic pipe_idle_i,
  input logic quiet_i,
  input logic desc_done_i,
  output logic [dl_dma_pkg::SeqBits-1:0] cur_seq_o,
  input logic r_err_i,
  input logic [dl_dma_pkg::SeqBits-1:0] r_err_seq_i,
  input logic spm_rd_err_i,
  input logic b_err_i,
  input logic [2**dl_dma_pkg::SeqBits-1:0] spm_wr_err_i,
  // pipeline control
  output logic stop_front_o,  // no new rows and read bursts
  output logic stop_back_o,  // no read-out, realignment, new writes
  output logic hold_later_o,  // the realigner takes rows of the current descriptor only
  output logic flush_o,
  // completion event, interrupt request of this channel
  output logic event_o,
  output logic irq_o
);

  import dl_dma_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_dma_seq: invalid configuration");
  end

  localparam int unsigned DescUseW = $clog2(DescDepth + 1);
  localparam int unsigned DoneUseW = $clog2(DoneDepth + 1);

  // ---------------------------------------------------------------------------------------------
  // Descriptor FIFO (a ring: queued descriptors and those loaded behind the current one), credits,
  // completion FIFO
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned PtrW = $clog2(DescDepth);
  localparam int unsigned Seqs = 2 ** SeqBits;

  if ((2 ** PtrW != DescDepth) || (Seqs < DescDepth + 1)) begin : gen_depth_check
    $fatal(1, "dl_dma_seq: DescDepth must be a power of two below 2 ** SeqBits");
  end

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [SeqBits-1:0] seq_t;

  chan_state_e                 state_q;
  chan_state_e                 state_d;
  desc_t       [DescDepth-1:0] ring_q;
  ptr_t                        head_q;  // oldest entry
  ptr_t                        load_ptr_q;  // the next entry to load
  ptr_t                        tail_q;  // the next free entry
  logic        [ DescUseW-1:0] fifo_cnt_q;  // entries (queued and loaded)
  logic        [ DescUseW-1:0] loaded_q;  // entries loaded behind the current descriptor
  logic                        cur_q;  // a current descriptor is in flight
  logic        [  TagBits-1:0] cur_tag_q;
  seq_t                        cur_seq_q;
  seq_t                        seq_ptr_q;  // sequence number of the next descriptor loaded
  logic        [ DoneUseW-1:0] credits_q;
  logic                        done_push;
  done_entry_t                 done_entry;
  logic                        done_push_ready;
  logic                        done_valid;
  done_entry_t                 done_head;
  logic        [ DoneUseW-1:0] done_usage;
  logic                        done_pop;
  logic                        aborting_q;
  logic                        error_flag_q;  // sticky ERROR of CH_STATUS
  logic                        refused_flag_q;  // sticky PUSH_REFUSED of CH_STATUS
  logic                        queued_any;  // an entry not yet loaded

  assign push_ok_o  = (fifo_cnt_q != DescUseW'(DescDepth)) && (credits_q != '0) && !aborting_q;
  assign done_pop   = done_pop_i && done_valid;
  assign queued_any = (fifo_cnt_q != loaded_q);

  // Every queued, loaded, current or completed-but-unread descriptor holds one credit, so the
  // completion FIFO always has room for the entries an abort writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_credits
    if (!rst_ni) begin
      credits_q <= DoneUseW'(DoneDepth);
    end else begin
      credits_q <= credits_q - DoneUseW'(push_i) + DoneUseW'(done_pop);
    end
  end

  always_ff @(posedge clk_i) begin : proc_ring
    if (push_i) begin
      ring_q[tail_q] <= push_desc_i;
    end
  end

  dl_fifo_sync #(
    .data_t     (done_entry_t),
    .Depth      (DoneDepth),
    .FallThrough(1'b0)
  ) u_done (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(done_push),
    .push_ready_o(done_push_ready),
    .push_data_i (done_entry),
    .pop_valid_o (done_valid),
    .pop_ready_i (done_pop),
    .pop_data_o  (done_head),
    .usage_o     (done_usage)
  );

  // ---------------------------------------------------------------------------------------------
  // Loading
  // ---------------------------------------------------------------------------------------------

  logic  [Seqs-1:0] err_q;  // an error of the descriptor with that sequence number
  logic  [Seqs-1:0] err_write_q;
  desc_t            cand;
  logic             cand_f2s;
  logic             cur_f2s;
  logic             rows_legal_done;
  logic             load_idle;
  logic             load_next;
  logic             load;
  logic             cur_done;  // the current descriptor completes OK in Run
  logic             region_done;  // a descriptor with an illegal row completes
  logic             abort_new;
  logic             cur_err;
  logic             any_err;

  assign cand = ring_q[load_ptr_q];
  // Overlap only from the fabric into the scratchpad (bit 31 selects the fabric region).
  assign cand_f2s = cand.src[31] && !cand.dst[31];
  assign cur_f2s = (src_kind_i == KindFabric) && (dst_kind_i == KindSpm);
  assign rows_legal_done = rows_done_i && !src_region_err_i && !dst_region_err_i;
  assign abort_new = cmd_abort_i && !aborting_q;
  assign cur_err = err_q[cur_seq_q];
  assign any_err = |err_q;

  assign cur_done = desc_done_i && (state_q == ChRun) && !cur_err && !aborting_q;
  assign region_done = (state_q == ChRun) && (loaded_q == '0) && rows_done_i &&
                       (src_region_err_i || dst_region_err_i) && pipe_idle_i;

  // In Idle the loaded descriptor becomes the current one; in Run it is loaded behind the
  // current one (and the newest loaded, if any) and stays in the ring until it becomes current.
  assign load_idle = (state_q == ChIdle) && !aborting_q && queued_any;
  assign load_next = (state_q == ChRun) && queued_any && rows_legal_done && !any_err &&
                     !aborting_q && cand_f2s && cur_f2s && !(cur_done && (loaded_q == '0));
  assign load = load_idle || load_next;

  assign load_o = load;
  assign load_desc_o = cand;
  assign load_seq_o = seq_ptr_q;
  assign cur_seq_o = cur_seq_q;

  // ---------------------------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------------------------

  logic roll_q;  // DoneNext rolls the loaded descriptors back (the current one failed)
  logic cur_leaves;  // the current descriptor's entry is written
  logic cur_next;  // the oldest loaded descriptor becomes the current one
  logic in_flight_state;
  logic newest;  // the descriptor whose entry is written now is the row generator's
  dma_status_e entry_status;
  logic entry_region;
  logic entry_failed;
  logic [TagBits-1:0] head_tag;

  assign in_flight_state = (state_q == ChRun) || (state_q == ChDrain);
  assign head_tag        = ring_q[head_q].tag;
  assign newest          = (loaded_q == '0);

  // Status of the current descriptor ended in Done: an error of it first, then an illegal row
  // (only the row generator's descriptor, the newest, can have one), then an abort. An error
  // response decides over an illegal row: the row generator runs ahead of the responses of the
  // rows before it.
  always_comb begin : proc_entry_status
    seq_t s;
    s            = cur_seq_q;
    entry_region = 1'b0;
    if (err_q[s]) begin
      entry_status = err_write_q[s] ? StatusWriteError : StatusReadError;
    end else if (newest && src_region_err_i) begin
      entry_status = StatusReadError;
      entry_region = 1'b1;
    end else if (newest && dst_region_err_i) begin
      entry_status = StatusWriteError;
      entry_region = 1'b1;
    end else if (aborting_q) begin
      entry_status = StatusAborted;
    end else begin
      entry_status = StatusOk;
    end
  end

  assign entry_failed = (entry_status == StatusReadError) || (entry_status == StatusWriteError);

  always_comb begin : proc_state_next
    state_d = state_q;
    case (state_q)
      ChIdle: begin
        if (aborting_q) begin
          state_d = ChDiscard;
        end else if (load) begin
          state_d = ChRun;
        end
      end
      ChRun: begin
        if (cur_err || aborting_q) begin
          state_d = ChDrain;
        end else if (cur_done && (loaded_q == '0)) begin
          state_d = ChIdle;
        end else if (region_done) begin
          state_d = ChDone;
        end
      end
      ChDrain: begin
        if (quiet_i) begin
          state_d = ChDone;
        end
      end
      ChDone: begin
        if (loaded_q != '0) begin
          state_d = ChDoneNext;
        end else if (aborting_q || abort_new) begin
          state_d = ChDiscard;
        end else if (entry_failed) begin
          state_d = ChStopped;
        end else begin
          state_d = ChIdle;
        end
      end
      ChDoneNext: begin
        // After an abort one entry per loaded descriptor; after an error of the current one all
        // of them are rolled back at once. Never Idle.
        if (!roll_q) begin
          if (loaded_q == '0) begin
            state_d = ChDiscard;
          end
        end else if (abort_new) begin
          state_d = ChDiscard;
        end else begin
          state_d = ChStopped;
        end
      end
      ChStopped: begin
        if (aborting_q) begin
          state_d = ChDiscard;
        end else if (cmd_restart_i) begin
          state_d = ChIdle;
        end
      end
      ChDiscard: begin
        if (fifo_cnt_q == '0) begin
          state_d = ChIdle;
        end
      end
      default: state_d = ChIdle;
    endcase
  end

  logic rollback;  // the loaded descriptors return to the queue
  logic pop_head;  // the ring's head leaves the ring
  logic next_entry;  // DoneNext writes the oldest loaded descriptor's entry
  logic discard_entry;

  assign rollback = (state_q == ChDoneNext) && roll_q;
  assign next_entry = (state_q == ChDoneNext) && !roll_q;
  assign discard_entry = (state_q == ChDiscard) && (fifo_cnt_q != '0);
  // The head leaves the ring when it becomes current or when it is discarded.
  assign pop_head = load_idle || cur_next || discard_entry;
  assign flush_o       = ((state_q == ChDone) && (loaded_q == '0)) || rollback ||
                         (next_entry && (loaded_q == '0));
  assign stop_back_o = (state_q != ChRun) || cur_err || aborting_q;
  assign stop_front_o = stop_back_o || any_err;
  // After an error of a loaded descriptor only the current one's rows are realigned and
  // written, so no byte of a failed read reaches a destination.
  assign hold_later_o = any_err;

  always_comb begin : proc_done_entry
    done_push  = 1'b0;
    done_entry = '0;
    case (state_q)
      ChRun: begin
        done_push         = cur_done;
        done_entry.status = StatusOk;
        done_entry.tag    = cur_tag_q;
      end
      ChDone: begin
        done_push         = 1'b1;
        done_entry.status = entry_status;
        done_entry.region = entry_region;
        done_entry.tag    = cur_tag_q;
      end
      ChDoneNext: begin
        // A loaded descriptor is still in the descriptor FIFO: an abort ends it ABORTED like
        // every queued one.
        done_push         = next_entry;
        done_entry.status = StatusAborted;
        done_entry.tag    = cur_tag_q;
      end
      ChDiscard: begin
        done_push         = discard_entry;
        done_entry.status = StatusAborted;
        done_entry.tag    = head_tag;
      end
      default: ;
    endcase
  end

  // In-flight bookkeeping. cur_q and cur_tag_q/cur_seq_q name the descriptor whose entry comes
  // next; the loaded ones behind it are the ring's first loaded_q entries, with the following
  // sequence numbers.

  assign cur_leaves = cur_done || (state_q == ChDone) || next_entry;
  assign cur_next   = cur_leaves && (loaded_q != '0) && !((state_q == ChDone) && !aborting_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_roll
    if (!rst_ni) begin
      roll_q <= 1'b0;
    end else if (state_q == ChDone) begin
      roll_q <= !aborting_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      state_q        <= ChIdle;
      aborting_q     <= 1'b0;
      head_q         <= '0;
      load_ptr_q     <= '0;
      tail_q         <= '0;
      fifo_cnt_q     <= '0;
      loaded_q       <= '0;
      cur_q          <= 1'b0;
      cur_seq_q      <= '0;
      seq_ptr_q      <= '0;
      error_flag_q   <= 1'b0;
      refused_flag_q <= 1'b0;
      event_o        <= 1'b0;
    end else begin
      if (cmd_clear_i) begin
        refused_flag_q <= 1'b0;
      end else if (push_refused_i) begin
        refused_flag_q <= 1'b1;
      end
      state_q    <= state_d;
      event_o    <= done_push;
      fifo_cnt_q <= fifo_cnt_q + DescUseW'(push_i) - DescUseW'(pop_head);
      if (push_i) begin
        tail_q <= tail_q + ptr_t'(1);
      end
      if (pop_head) begin
        head_q <= head_q + ptr_t'(1);
      end
      // The load pointer: past the loaded entry; back to the head at a rollback (the head itself
      // when it is dropped with the last entry).
      if (rollback) begin
        load_ptr_q <= head_q;
      end else if (load || discard_entry) begin
        load_ptr_q <= load_ptr_q + ptr_t'(1);
      end
      if (rollback) begin
        loaded_q <= '0;
      end else begin
        loaded_q <= loaded_q + DescUseW'(load_next) - DescUseW'(cur_next);
      end
      if (load_idle) begin
        cur_q <= 1'b1;
      end else if (cur_leaves && !cur_next) begin
        cur_q <= 1'b0;
      end
      if (load) begin
        seq_ptr_q <= seq_ptr_q + seq_t'(1);
      end
      if (load_idle) begin
        cur_seq_q <= seq_ptr_q;
      end else if (cur_next) begin
        cur_seq_q <= cur_seq_q + seq_t'(1);
      end
      if (abort_new) begin
        aborting_q <= 1'b1;
      end else if ((state_q == ChDiscard) && (fifo_cnt_q == '0)) begin
        aborting_q <= 1'b0;
      end
      if (cmd_clear_i) begin
        error_flag_q <= 1'b0;
      end else if (done_push && ((done_entry.status == StatusReadError) ||
                                 (done_entry.status == StatusWriteError))) begin
        error_flag_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_cur_tag
    if (load_idle) begin
      cur_tag_q <= cand.tag;
    end else if (cur_next) begin
      cur_tag_q <= head_tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Errors and their descriptor
  // ---------------------------------------------------------------------------------------------

  // An R beat's error belongs to its burst's descriptor and a scratchpad write error to its
  // word's; B and scratchpad read errors can only be the current one's (fabric destinations and
  // scratchpad sources never overlap). The first error of a descriptor decides its status; in
  // one cycle a read error comes first. A sequence number's flags are cleared when it is loaded.
  logic [Seqs-1:0] rd_err_seq;  // a read error of that sequence number in this cycle
  logic [Seqs-1:0] wr_err_seq;

  always_comb begin : proc_error_seq
    for (int unsigned i = 0; i < Seqs; i++) begin
      rd_err_seq[i] = (r_err_i && (r_err_seq_i == seq_t'(i))) ||
                      (spm_rd_err_i && (cur_seq_q == seq_t'(i)));
      wr_err_seq[i] = spm_wr_err_i[i] || (b_err_i && (cur_seq_q == seq_t'(i)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_errors
    if (!rst_ni) begin
      err_q       <= '0;
      err_write_q <= '0;
    end else if (flush_o) begin
      err_q       <= '0;
      err_write_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Seqs; i++) begin
        if (load && (seq_ptr_q == seq_t'(i))) begin
          err_q[i]       <= 1'b0;
          err_write_q[i] <= 1'b0;
        end else if (in_flight_state && !err_q[i] && (rd_err_seq[i] || wr_err_seq[i])) begin
          err_q[i]       <= 1'b1;
          err_write_q[i] <= !rd_err_seq[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status and interrupt
  // ---------------------------------------------------------------------------------------------

  logic [DescUseW:0] desc_free;

  assign desc_free = (DescUseW + 1)'(DescDepth) - (DescUseW + 1)'(fifo_cnt_q);

  always_comb begin : proc_status
    status_o              = '0;
    status_o.active       = cur_q;
    status_o.stopped      = (state_q == ChStopped);
    status_o.aborting     = aborting_q;
    status_o.error        = error_flag_q;
    status_o.push_refused = refused_flag_q;
    status_o.queued       = 4'(fifo_cnt_q);
    status_o.done_count   = 4'(done_usage);
    status_o.credits      = (32'(credits_q) < 32'(desc_free)) ? 4'(credits_q) : 4'(desc_free);
    status_o.done_head    = done_valid ? done_head : '0;
  end

  assign irq_o = (ctrl_i.irq_done_en && done_valid) || (ctrl_i.irq_err_en && error_flag_q);

  // The channel's class is used by the port engine.
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.qos_class};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  push_only_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_ok_o);
  done_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_push |-> done_push_ready);
  credits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (credits_q <= DoneUseW'(DoneDepth)) &&
    (32'(credits_q) + 32'(fifo_cnt_q) + 32'(done_usage) + 32'(cur_q) == DoneDepth));
  ring_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (loaded_q <= fifo_cnt_q) && (fifo_cnt_q <= DescUseW'(DescDepth)) &&
    (load_ptr_q == head_q + ptr_t'(loaded_q)) && (tail_q == head_q + ptr_t'(fifo_cnt_q)));
  loaded_behind_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (loaded_q != '0) |-> cur_q || roll_q && (state_q == ChDoneNext));
  idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == ChIdle) || (state_q == ChStopped) || (state_q == ChDiscard) |->
    !cur_q && (loaded_q == '0));
  load_next_overlaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_next |-> cur_f2s && cand_f2s && rows_legal_done);
  flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_o |-> quiet_i);
`endif

endmodule
