// dl_recovery_replay: replay log of one group slot on its main slot's data port, between the
// redundancy unit's slot side (group side) and the slot's data router.
// Log: an access granted by the router and not cancelled is written at the tail; its response
// (data or error) into the entry when the router answers. An in-order FIFO of one bit per
// forwarded grant (cancelled ones too) marks the logged responses; its depth is the outstanding
// count. retire_i removes the head; flush_i empties the log. Nothing reaches the router while the
// log is full or quiesce_i (the group's request waits ungranted).
// Deferral (defer_i, late): an access outside the scratchpad granted then is cancelled toward
// the router and kept; it is answered with data 0 once held_i and nothing is outstanding, or
// forwarded again while reissue_i, logged and answered as usual.
// Replay: from replay_start_i (pointer at the head) until the entries are used, nothing is
// forwarded; the group's request is granted in its cycle, answered from its entry in the next
// and compared: a difference of an uncancelled access, sleep_i, or ReplayTimeout cycles of run_i
// without a grant raise replay_fault_o (registered) and stop forwarding until the next replay
// start or flush. A cancelled replayed access is answered and consumes no entry.
// Skipped retires (skip_retire_i, late, into a counter): dropped by skip_drop_i, applied one per
// cycle without retire_i while skip_apply_i.
// Timing: request valid, grant and response each pass one 2:1 select selected by flops; the
// cancel one kept gate (dl_recovery_cancel_gate) behind its late inputs.
// Latency: replay response one cycle after the replay grant; router responses pass unchanged.
module dl_recovery_replay #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter  type             data_req_t = dl_pkg::dl_data_req_t,
  parameter  type             data_rsp_t = dl_pkg::dl_data_rsp_t,
  localparam int unsigned     Entries    = Cfg.ReplayEntries,
  localparam int unsigned     CountBits  = $clog2(Entries + 1)
) (
  // clock and reset
  input  logic                      clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                      rst_ni,
  // verilator lint_on SYNCASYNCNET
  // group side (the redundancy unit's main slot)
  input  logic                      grp_req_valid_i,
  input  data_req_t                 grp_req_i,
  output logic                      grp_gnt_o,
  input  logic                      grp_cancel_i,
  output logic                      grp_rsp_valid_o,
  output data_rsp_t                 grp_rsp_o,
  // router side
  output logic                      rtr_req_valid_o,
  output data_req_t                 rtr_req_o,
  input  logic                      rtr_gnt_i,
  output logic                      rtr_cancel_o,
  input  logic                      rtr_rsp_valid_i,
  input  data_rsp_t                 rtr_rsp_i,
  // control
  input  logic                      retire_i,         // the head entry's instruction left WB
  input  logic                      flush_i,          // members cleared: drop every entry
  input  logic                      replay_start_i,   // rollback done: replay from the head
  input  logic                      run_i,            // the group runs: the watchdog counts
  input  logic                      quiesce_i,        // flop: forward no new request
  input  logic                      defer_i,          // late: defer this cycle's grant
  input  logic                      defer_main_i,     // early terms of defer_i (ctrl)
  input  logic                      defer_outvote_i,
  input  logic                      defer_resync_i,
  input  logic                      mismatch_i,       // late: the compare flags of defer_i
  input  logic                      main_mismatch_i,
  input  logic                      nomajority_i,
  input  logic                      reissue_i,        // flop: forward the deferred access
  input  logic                      held_i,           // flop: the group is held
  input  logic                      sleep_i,          // the group sleeps (sleep and no wake)
  input  logic                      skip_retire_i,    // late: a retire the set did not take
  input  logic                      skip_drop_i,      // flop-decoded: drop the skipped retires
  input  logic                      skip_apply_i,     // flop-decoded: apply them
  output logic                      rsp_commit_o,     // logged or replayed response of a commit
  output logic                      drained_o,        // no forwarded access without its response
  output logic                      replaying_o,      // flop
  output logic                      replay_fault_o,   // flop, one cycle
  output logic      [CountBits-1:0] entries_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_recovery_replay: invalid configuration");
  end

  localparam int unsigned PtrBits = $clog2(Entries);
  localparam int unsigned TimerBits = dl_recovery_pkg::ReplayTimerBits;
  localparam logic [PtrBits-1:0] LastPtr = PtrBits'(Entries - 1);

  function automatic logic [PtrBits-1:0] ptr_next(logic [PtrBits-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Port selects (each a 2:1 select by a flop)
  // ---------------------------------------------------------------------------------------------

  logic      replaying_q;
  logic      block_q;  // log full
  logic      stop_q;  // a replay fault: nothing is forwarded until the next replay start
  logic      replay_rsp_q;
  data_rsp_t replay_rsp_data_q;
  logic      fwd_grant;  // a request forwarded and granted by the router
  logic      replay_grant;
  logic      replay_take;  // a replay grant that consumes its entry (not cancelled, late)
  logic      no_forward;  // from flops: replaying, full, stopped or quiesced
  logic      deferred_q;  // a deferred access is kept (deferred_req_q)
  data_req_t deferred_req_q;
  logic      deferred_answer;  // answer the deferred access to the held group now
  logic      order_valid;
  logic      order_suppress;  // the oldest forwarded grant is a deferred access's cancel
  logic      may_defer;  // the group's request may answer late: outside the scratchpad

  assign no_forward = replaying_q || block_q || stop_q || quiesce_i;
  // From the request's address (EX/MEM register), early in the cycle.
  assign may_defer  = dl_pkg::dl_decode_region(Cfg, grp_req_i.addr) != dl_pkg::RegionSpm;

  always_comb begin : proc_router_request
    rtr_req_valid_o = no_forward ? 1'b0 : grp_req_valid_i;
    rtr_req_o       = grp_req_i;
    if (deferred_q) begin
      rtr_req_valid_o = reissue_i && !block_q;
      rtr_req_o       = deferred_req_q;
    end
  end

  // The cancel: the group's, or the deferral of this cycle's grant outside the scratchpad; none
  // while a deferred access is kept. The late inputs (the group's cancel and the compare flags
  // of the deferral) meet the early terms in one kept gate.
  dl_recovery_cancel_gate u_cancel_gate (
    .block_i        (deferred_q),
    .main_term_i    (defer_main_i && may_defer),
    .outvote_term_i (defer_outvote_i && may_defer),
    .resync_term_i  (defer_resync_i && may_defer),
    .cancel_i       (grp_cancel_i),
    .mismatch_i     (mismatch_i),
    .main_mismatch_i(main_mismatch_i),
    .nomajority_i   (nomajority_i),
    .y_o            (rtr_cancel_o)
  );

  assign grp_gnt_o       = replaying_q ? grp_req_valid_i : (rtr_gnt_i && !deferred_q);
  // With the response FIFO empty no router response can come in this cycle.
  assign deferred_answer = deferred_q && held_i && !order_valid;
  always_comb begin : proc_group_response
    grp_rsp_valid_o = rtr_rsp_valid_i && !order_suppress;
    grp_rsp_o       = rtr_rsp_i;
    if (replay_rsp_q) begin
      grp_rsp_valid_o = 1'b1;
      grp_rsp_o       = replay_rsp_data_q;
    end else if (deferred_answer) begin
      grp_rsp_valid_o = 1'b1;
      grp_rsp_o       = '0;
    end
  end

  assign fwd_grant    = rtr_req_valid_o && rtr_gnt_i;
  assign replay_grant = replaying_q && grp_req_valid_i;
  // A cancelled access of the re-executed stream (an older instruction traps) was not logged the
  // first time either: it is answered, as the data port requires, but takes no entry.
  assign replay_take  = replay_grant && !grp_cancel_i;

  // ---------------------------------------------------------------------------------------------
  // Response order: one bit per forwarded grant, set when it created an entry
  // ---------------------------------------------------------------------------------------------

  logic                         order_push_ready;
  logic                         order_logged;
  logic [$clog2(Entries+1)-1:0] order_usage;
  logic                         create;
  logic                         defer_take;  // this cycle's grant is deferred

  // The cancel is late in the grant cycle; it decides only the FIFO bits, the tail and the
  // deferral.
  assign create     = fwd_grant && !rtr_cancel_o;
  assign defer_take = fwd_grant && !deferred_q && defer_i && may_defer && !grp_cancel_i;

  dl_fifo_sync #(
    .data_t     (logic),
    .Depth      (Entries),
    .FallThrough(1'b0)
  ) u_order (
    .clk_i,
    .rst_ni,
    .flush_i     (1'b0),
    .push_valid_i(fwd_grant),
    .push_ready_o(order_push_ready),
    .push_data_i (create),
    .pop_valid_o (order_valid),
    .pop_ready_i (rtr_rsp_valid_i),
    .pop_data_o  (order_logged),
    .usage_o     (order_usage)
  );

  // The router's answer to the deferred access's cancelled forwarding is not passed on: it is
  // the response after the suppress_left_q older ones (flops, so that the late deferral has no
  // path to the response valid).
  logic                         suppress_pending_q;
  logic [$clog2(Entries+1)-1:0] suppress_left_q;

  assign order_suppress = suppress_pending_q && (suppress_left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_suppress
    if (!rst_ni) begin
      suppress_pending_q <= 1'b0;
      suppress_left_q    <= '0;
    end else if (defer_take) begin
      suppress_pending_q <= 1'b1;
      suppress_left_q    <= order_usage - $bits(order_usage)'(rtr_rsp_valid_i);
    end else if (suppress_pending_q && rtr_rsp_valid_i) begin
      suppress_pending_q <= suppress_left_q != '0;
      suppress_left_q    <= suppress_left_q - 1'b1;
    end
  end

  logic rsp_logged;
  assign rsp_logged = rtr_rsp_valid_i && order_valid && order_logged;
  assign drained_o  = !order_valid && !deferred_q;

  // The deferred access: kept from its grant until it is answered to the held group, forwarded
  // again (its entry is then created like any other), or the log is flushed.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_deferred
    if (!rst_ni) begin
      deferred_q <= 1'b0;
    end else if (flush_i || deferred_answer || (deferred_q && fwd_grant)) begin
      deferred_q <= 1'b0;
    end else if (defer_take) begin
      deferred_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : proc_deferred_req
    if (defer_take) begin
      deferred_req_q <= grp_req_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entries and pointers
  // ---------------------------------------------------------------------------------------------

  data_req_t [  Entries-1:0] entry_req_q;
  data_rsp_t [  Entries-1:0] entry_rsp_q;
  logic      [  Entries-1:0] entry_rsp_valid_q;
  logic      [  PtrBits-1:0] head_q;
  logic      [  PtrBits-1:0] tail_q;
  logic      [  PtrBits-1:0] rsp_ptr_q;
  logic      [  PtrBits-1:0] replay_ptr_q;
  logic      [CountBits-1:0] count_q;
  logic      [CountBits-1:0] count_d;
  logic      [CountBits-1:0] replay_left_q;
  logic      [CountBits-1:0] replay_left_d;
  logic                      retire;
  logic      [CountBits-1:0] skip_q;  // skipped retires not yet applied
  logic                      skip_take;  // a skipped retire is applied in this cycle

  assign skip_take = skip_apply_i && !retire_i && (skip_q != '0);
  assign retire    = (retire_i || skip_take) && (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_skip
    if (!rst_ni) begin
      skip_q <= '0;
    end else if (flush_i || skip_drop_i) begin
      skip_q <= CountBits'(skip_retire_i);
    end else if (skip_retire_i && (skip_q != CountBits'(Entries))) begin
      skip_q <= skip_q + 1'b1;
    end else if (skip_take) begin
      skip_q <= skip_q - 1'b1;
    end
  end

  always_comb begin : proc_count
    count_d = count_q + CountBits'(create) - CountBits'(retire);
  end

  always_comb begin : proc_replay_left
    replay_left_d = replay_left_q;
    if (replay_start_i) begin
      replay_left_d = count_d;
    end else if (replay_take) begin
      replay_left_d = replay_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_pointers
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      rsp_ptr_q     <= '0;
      replay_ptr_q  <= '0;
      count_q       <= '0;
      replay_left_q <= '0;
      replaying_q   <= 1'b0;
      block_q       <= 1'b0;
    end else if (flush_i) begin
      head_q        <= '0;
      tail_q        <= '0;
      rsp_ptr_q     <= '0;
      replay_ptr_q  <= '0;
      count_q       <= '0;
      replay_left_q <= '0;
      replaying_q   <= 1'b0;
      block_q       <= 1'b0;
    end else begin
      if (create) tail_q <= ptr_next(tail_q);
      if (retire) head_q <= ptr_next(head_q);
      if (rsp_logged) rsp_ptr_q <= ptr_next(rsp_ptr_q);
      if (replay_start_i) begin
        replay_ptr_q <= retire ? ptr_next(head_q) : head_q;
      end else if (replay_take) begin
        replay_ptr_q <= ptr_next(replay_ptr_q);
      end
      count_q       <= count_d;
      replay_left_q <= replay_left_d;
      replaying_q   <= replay_left_d != '0;
      block_q       <= count_d == CountBits'(Entries);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_entry_valid
    if (!rst_ni) begin
      entry_rsp_valid_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (create && (tail_q == PtrBits'(e))) begin
          entry_rsp_valid_q[e] <= 1'b0;
        end else if (rsp_logged && (rsp_ptr_q == PtrBits'(e))) begin
          entry_rsp_valid_q[e] <= 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_entry
    always_ff @(posedge clk_i) begin : proc_entry_data
      if (fwd_grant && (tail_q == PtrBits'(e))) begin
        entry_req_q[e] <= rtr_req_o;
      end
      if (rsp_logged && (rsp_ptr_q == PtrBits'(e))) begin
        entry_rsp_q[e] <= rtr_rsp_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Replay response, compare and watchdog
  // ---------------------------------------------------------------------------------------------

  logic                 replay_mismatch;
  logic [TimerBits-1:0] timer_q;
  logic                 timeout;
  logic                 fault_q;
  logic                 replay_commit_q;  // the replay response belongs to a logged access

  logic                 diverged;  // the re-executed stream left its log in this cycle

  assign replay_mismatch = grp_req_i != entry_req_q[replay_ptr_q];
  assign diverged        = (replay_take && replay_mismatch) || (replaying_q && sleep_i)
                        || (replaying_q && run_i && timeout);
  assign timeout = timer_q == TimerBits'(dl_recovery_pkg::ReplayTimeout);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_replay_rsp
    if (!rst_ni) begin
      replay_rsp_q    <= 1'b0;
      replay_commit_q <= 1'b0;
      timer_q         <= '0;
      fault_q         <= 1'b0;
    end else begin
      replay_rsp_q    <= replay_grant;
      replay_commit_q <= replay_take;
      if (!replaying_q || replay_grant || timeout || replay_start_i) begin
        timer_q <= '0;
      end else if (run_i) begin
        timer_q <= timer_q + 1'b1;
      end
      fault_q <= diverged;
    end
  end

  // A diverged stream must not reach memory: from the cycle after a differing replayed access
  // (its compare ends in this flop, like the fault) the group's requests wait ungranted until
  // the sequence that the fault starts replays again, or the log is flushed.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stop
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else if (replay_start_i || flush_i) begin
      stop_q <= 1'b0;
    end else if (diverged) begin
      stop_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : proc_replay_data
    if (replay_grant) begin
      replay_rsp_data_q <= entry_rsp_q[replay_ptr_q];
    end
  end

  assign replaying_o    = replaying_q;
  assign replay_fault_o = fault_q;
  assign entries_o      = count_q;
  assign rsp_commit_o   = rsp_logged || replay_commit_q;

  logic unused_order;
  assign unused_order = order_push_ready;

`ifndef SYNTHESIS
  // The order FIFO never overflows: one access per cycle, one response per grant.
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_grant |-> order_push_ready)
  else $error("dl_recovery_replay: response order overflow");
  // A router response only for a forwarded grant.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rtr_rsp_valid_i |-> order_valid)
  else $error("dl_recovery_replay: router response without a forwarded access");
  // No entry is created into a full log, none while replaying.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   create |-> (count_q != CountBits'(Entries)) && !replaying_q)
  else $error("dl_recovery_replay: entry created into a full log or during replay");
  // A retired or replayed entry has its response.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire |-> entry_rsp_valid_q[head_q] || rsp_logged)
  else $error("dl_recovery_replay: entry retired before its response");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   replay_grant |-> entry_rsp_valid_q[replay_ptr_q])
  else $error("dl_recovery_replay: replayed entry without its response");
  // The log is flushed only with nothing outstanding.
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> drained_o && !fwd_grant)
  else $error("dl_recovery_replay: log flushed with an access outstanding");
  // A grant reaches the group only for its request.
  assert property (@(posedge clk_i) disable iff (!rst_ni) grp_gnt_o |-> grp_req_valid_i)
  else $error("dl_recovery_replay: grant without a request");
  // The router grants only a forwarded request: while replaying, full, stopped or quiesced the
  // group's request then waits ungranted.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rtr_gnt_i |-> rtr_req_valid_o)
  else $error("dl_recovery_replay: router grant without a forwarded request");
  // A replay response comes exactly one cycle after its replay grant.
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_grant |=> replay_rsp_q)
  else $error("dl_recovery_replay: replay response not in the cycle after its grant");
  // An access is deferred only while nothing else is, in a cycle of forwarding (not replaying).
  assert property (@(posedge clk_i) disable iff (!rst_ni) defer_take |-> !replaying_q)
  else $error("dl_recovery_replay: access deferred while replaying");
  // The deferred access is forwarded again only on request and answered only to a held group.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   deferred_q && rtr_req_valid_o |-> reissue_i && !held_i)
  else $error("dl_recovery_replay: deferred access forwarded without a re-issue");
  // A suppressed router response is the cancelled forwarding of the deferred access: unlogged.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rtr_rsp_valid_i && order_suppress |-> !order_logged)
  else $error("dl_recovery_replay: logged response suppressed");
  // A router response never meets the deferred answer.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   deferred_answer |-> !rtr_rsp_valid_i && !replay_rsp_q)
  else $error("dl_recovery_replay: deferred answer beside another response");
  // A replay starts only when every response is in.
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_start_i |-> drained_o)
  else $error("dl_recovery_replay: replay started with an access outstanding");
  // A router response never meets a replay response.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(replay_rsp_q && rtr_rsp_valid_i))
  else $error("dl_recovery_replay: router and replay responses in one cycle");
  // Skipped retires name entries of the log.
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_take |-> count_q != '0)
  else $error("dl_recovery_replay: skipped retire of an empty log");
  // The retire never names an empty log.
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_i |-> count_q != '0)
  else $error("dl_recovery_replay: retire of an empty log");
  // The kept cancel gate gives the select of the cancel toward the router.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rtr_cancel_o == (!deferred_q && (grp_cancel_i || (defer_i && may_defer))))
  else $error("dl_recovery_replay: cancel toward the router differs from its select");
`endif

endmodule
