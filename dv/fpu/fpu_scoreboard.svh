// fpu_scoreboard: a cycle model of dl_fpu's issue, pipeline, iterative unit and result port,
// written from the core document's section Floating-point unit (Interface; Latency and
// throughput) and stepped with the ports of every cycle (fpu_snapshot_t). It holds the three
// stage registers, the result register (rsp_o comes from it) and the divide or square root in
// flight, each with the reference's result. The result register is loaded, when it is free
// (empty, or taken in that cycle), by a finished divide or square root first, else by the last
// stage; when both hold a result the pipeline holds for that cycle. When the iterative unit
// finishes is not specified to the cycle: the model learns that its result was loaded from
// the next cycle's result port, so each cycle is checked one cycle later, with the next
// cycle's ports at hand. Each cycle it checks:
//   - the result port against the result register: rsp_valid_o, and the value, flags and tag
//     of the reference (so no result of a flushed operation, none twice, none changed before it
//     is taken); an operation accepted at the end of cycle n is offered in cycle n + 4 when
//     nothing holds;
//   - the pipeline holds (every stage keeps its contents) exactly while the result register is
//     not free or a divide/sqrt result takes it with the last stage full; req_ready_o for a
//     pipelined operation is high exactly when it moves (one accepted per cycle);
//   - req_ready_o for a divide or square root: low while one is in flight or waits in the
//     iterative unit, high when none is (either in the cycle its result leaves the unit); its
//     result is offered at most DivSqrtBound = 20 cycles after acceptance, not counting the
//     cycles in which the result register was not free (an offered result stays until taken);
//   - busy_o: an operation in flight or a result offered;
//   - flush_i drops every operation in flight and the offered result, and req_ready_o is low
//     with it (nothing is accepted);
//     reset leaves nothing offered and busy_o low.
// An operation is accepted when req_valid_i, req_ready_o and not flush_i; a result is taken
// when rsp_valid_o, rsp_ready_i and not flush_i.
class fpu_scoreboard;
  localparam int unsigned Stages = dl_fpu_pkg::FpuPipeLatency - 1;
  localparam int unsigned DivSqrtBound = 20;

  dl_tb_report   rpt;
  fpu_coverage   cov;

  fpu_entry_t    pipe[Stages];  // pipe[k]: stage register k + 1
  bit            pipe_valid[Stages];
  fpu_entry_t    res;           // the result register
  bit            res_valid = 0;
  bit            res_from_ds = 0;
  fpu_entry_t    ds;            // in the iterative unit
  bit            ds_valid = 0;
  bit            ds_late_reported = 0;
  longint        ds_blocked = 0;  // cycles the result register was not free
  fpu_snapshot_t pending;       // the cycle to check once the next one is known
  bit            pending_valid = 0;
  longint        pending_cycle = 0;

  // Figures
  longint        accepted_pipe = 0;
  longint        accepted_iter = 0;
  longint        results = 0;
  longint        flushed_ops = 0;
  longint        reset_ops = 0;
  longint        hold_cycles = 0;
  longint        priority_holds = 0;  // a divide/sqrt result loaded with the last stage full
  longint        pipe_lat_min = 1 << 30;
  longint        pipe_lat_max = 0;
  longint        pipe_lat_exact = 0;  // pipelined results offered FpuPipeLatency after acceptance
  longint        iter_lat_min = 1 << 30;
  longint        iter_lat_max = 0;
  longint        offer_cycles_pipe = 0;  // cycles a pipelined request was offered (no flush)
  longint        value_errors = 0;

  function new(dl_tb_report rpt, fpu_coverage cov);
    this.rpt = rpt;
    this.cov = cov;
    clear();
  endfunction

  function void clear();
    foreach (pipe_valid[k]) pipe_valid[k] = 0;
    res_valid = 0;
    ds_valid = 0;
    ds_late_reported = 0;
  endfunction

  function int unsigned in_flight();
    int unsigned n = ds_valid + res_valid;
    foreach (pipe_valid[k]) n += pipe_valid[k];
    return n;
  endfunction

  function string describe(fpu_entry_t e);
    return $sformatf("%s rm=%0d a=%08h b=%08h c=%08h tag=%02h", e.req.op.name(), e.req.rm,
                     e.req.a, e.req.b, e.req.c, e.req.tag);
  endfunction

  // Takes the ports of one cycle; checks the cycle before it.
  function void step(fpu_snapshot_t s, longint cycle);
    if (pending_valid) check_cycle(pending, s, pending_cycle);
    if (s.rst_n !== 1'b1) begin
      `FPU_CHECK(rpt, s.rsp_valid === 1'b0, "rsp_valid_o not low in reset");
      `FPU_CHECK(rpt, s.busy === 1'b0, "busy_o not low in reset");
      reset_ops += in_flight();
      clear();
      pending_valid = 0;
      return;
    end
    pending = s;
    pending_cycle = cycle;
    pending_valid = 1;
  endfunction

  // Checks the last cycle taken (at the end of a run, with nothing loaded after it).
  function void finish(fpu_snapshot_t s);
    if (pending_valid) begin
      s.rsp_valid = 1'b0;
      check_cycle(pending, s, pending_cycle);
      pending_valid = 0;
    end
  endfunction

  function void check_cycle(fpu_snapshot_t s, fpu_snapshot_t next, longint cycle);
    bit rsp_free;
    bit ds_load;
    bit pipe_load;
    bit advance;
    bit accept;
    bit take;
    bit flush = (s.flush === 1'b1);
    int unsigned last = Stages - 1;

    `FPU_CHECK(rpt, s.busy === (in_flight() != 0), $sformatf(
               "cycle %0d: busy_o %b with %0d operations in flight or offered", cycle, s.busy,
               in_flight()));

    // The result port shows the result register.
    if (res_valid) begin
      bit ok = (s.rsp_valid === 1'b1) && (s.rsp.tag === res.req.tag) &&
               (s.rsp.value === res.value) && (s.rsp.flags === res.flags);
      `FPU_CHECK(rpt, ok, $sformatf(
                 {"cycle %0d: %s: offered valid %b tag %02h value %08h flags %05b, ",
                  "expected %08h flags %05b"},
                 cycle, describe(res), s.rsp_valid, s.rsp.tag, s.rsp.value, s.rsp.flags,
                 res.value, res.flags));
      if (!ok) value_errors++;
    end else begin
      `FPU_CHECK(rpt, s.rsp_valid === 1'b0, $sformatf(
                 "cycle %0d: result offered (tag %02h value %08h) with none due", cycle,
                 s.rsp.tag, s.rsp.value));
    end

    rsp_free = !res_valid || (s.rsp_ready === 1'b1);
    // A divide/sqrt result was loaded when the next cycle offers it.
    ds_load = ds_valid && rsp_free && !flush && (next.rst_n === 1'b1) &&
              (next.rsp_valid === 1'b1) && (next.rsp.tag === ds.req.tag);
    pipe_load = rsp_free && !ds_load && pipe_valid[last];
    advance = rsp_free && !(ds_load && pipe_valid[last]);

    if (ds_valid && !rsp_free) ds_blocked++;
    if (ds_valid && !ds_load && !ds_late_reported &&
        (cycle + 1 - ds.accepted - ds_blocked > DivSqrtBound)) begin
      `FPU_CHECK(rpt, 0, $sformatf("%s: no result %0d cycles after acceptance", describe(ds),
                                   DivSqrtBound));
      ds_late_reported = 1;
    end

    // req_ready_o: low in a flush cycle (Interface, handshake rules)
    if (flush) begin
      `FPU_CHECK(rpt, s.req_ready === 1'b0, $sformatf("cycle %0d: req_ready_o high with flush_i",
                                                      cycle));
    end else begin
      if (fpu_is_iterative(s.req.op)) begin
        if (!ds_valid) begin
          `FPU_CHECK(rpt, s.req_ready === 1'b1, $sformatf(
                     "cycle %0d: req_ready_o low for %s with none in flight", cycle,
                     s.req.op.name()));
        end else if (!ds_load) begin
          `FPU_CHECK(rpt, s.req_ready === 1'b0, $sformatf(
                     "cycle %0d: req_ready_o high for %s while %s is in flight", cycle,
                     s.req.op.name(), describe(ds)));
        end
      end else begin
        `FPU_CHECK(rpt, s.req_ready === advance, $sformatf(
                   "cycle %0d: req_ready_o %b for %s, pipeline %s", cycle, s.req_ready,
                   s.req.op.name(), advance ? "moves" : "holds"));
        if (s.req_valid === 1'b1) offer_cycles_pipe++;
      end
    end

    accept = (s.req_valid === 1'b1) && (s.req_ready === 1'b1) && !flush;
    take = res_valid && (s.rsp_ready === 1'b1) && !flush;

    if (flush) begin
      flushed_ops += in_flight();
      clear();
      return;
    end

    if (take) begin
      results++;
      cov.sample(fpu_ref_op(res.req.op), int'(res.req.rm), res.req.a, res.req.b, res.req.c,
                 res.value, res.flags);
      res_valid = 0;
    end
    if (!advance) hold_cycles++;
    if (ds_load && pipe_valid[last]) priority_holds++;
    if (ds_load) begin
      longint lat = cycle + 1 - ds.accepted - ds_blocked;
      if (lat < iter_lat_min) iter_lat_min = lat;
      if (lat > iter_lat_max) iter_lat_max = lat;
      `FPU_CHECK(rpt, lat <= DivSqrtBound, $sformatf(
                 "%s: result offered %0d cycles after acceptance (bound %0d)", describe(ds),
                 lat, DivSqrtBound));
      res = ds;
      res_valid = 1;
      res_from_ds = 1;
      ds_valid = 0;
    end else if (pipe_load) begin
      longint lat = cycle + 1 - pipe[last].accepted;
      if (lat < pipe_lat_min) pipe_lat_min = lat;
      if (lat > pipe_lat_max) pipe_lat_max = lat;
      if (lat == dl_fpu_pkg::FpuPipeLatency) pipe_lat_exact++;
      res = pipe[last];
      res_valid = 1;
      res_from_ds = 0;
    end
    if (advance) begin
      for (int k = int'(last); k > 0; k--) begin
        pipe[k] = pipe[k-1];
        pipe_valid[k] = pipe_valid[k-1];
      end
      pipe_valid[0] = 0;
    end

    if (accept) begin
      fpu_entry_t e;
      int unsigned value;
      int unsigned flags;
      e.req = s.req;
      fpu_ref_compute(int'(fpu_ref_op(s.req.op)), int'(s.req.rm), s.req.a, s.req.b, s.req.c,
                      value, flags);
      e.value = value;
      e.flags = 5'(flags);
      e.accepted = cycle;
      e.offered = 0;
      e.was_offered = 0;
      if (fpu_is_iterative(s.req.op)) begin
        accepted_iter++;
        ds = e;
        ds_valid = 1;
        ds_late_reported = 0;
        ds_blocked = 0;
      end else begin
        accepted_pipe++;
        pipe[0] = e;
        pipe_valid[0] = 1;
      end
    end
  endfunction

  function void summary();
    $display($sformatf({"fpu scoreboard: %0d pipelined and %0d divide/sqrt operations accepted, ",
              "%0d results checked, %0d dropped by flush, %0d by reset, %0d hold cycles ",
              "(%0d for a divide/sqrt result)"},
             accepted_pipe, accepted_iter, results, flushed_ops, reset_ops, hold_cycles,
             priority_holds));
    if (results != 0) begin
      $display($sformatf({"fpu latency: pipelined %0d .. %0d cycles (%0d results at ",
                          "FpuPipeLatency = %0d), divide/sqrt %0d .. %0d cycles (bound %0d; ",
                          "cycles the result register was not free not counted)"},
               pipe_lat_min, pipe_lat_max, pipe_lat_exact, dl_fpu_pkg::FpuPipeLatency,
               iter_lat_min, iter_lat_max, DivSqrtBound));
    end
  endfunction
endclass
