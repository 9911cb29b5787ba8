// fpu_scoreboard: a cycle model of dl_fpu's issue, pipeline, iterative unit and result port,
// written from the core document's section Floating-point unit (Interface; Latency and
// throughput), stepped with the ports of every cycle (fpu_snapshot_t). It holds the
// FpuPipeLatency = 4 positions of the pipeline (three stage registers and the result register)
// and the one divide or square root in flight, with the reference's result of each. Each cycle
// it checks:
//   - busy_o: an operation in flight or a result offered;
//   - the result port: a pipelined result is offered in the cycle it reaches the result
//     register, unless a finished divide or square root is offered (which it then follows); an
//     offered result stays, unchanged, until taken or flushed; its value, flags and tag are the
//     reference's; nothing else is offered (no result of a flushed operation);
//   - the pipeline holds (every position keeps its contents) exactly while an offered result
//     is not taken, or while a divide or square root result is offered with a pipelined result
//     waiting; req_ready_o for a pipelined operation is high exactly when it does not hold;
//   - req_ready_o for a divide or square root: low while one is in flight or its result waits,
//     high when none is (either in the cycle its result is taken); a divide or square root
//     result is offered at most DivSqrtBound = 20 cycles after its acceptance;
//   - flush_i drops every operation in flight and the offered result, and accepts nothing;
//     reset leaves nothing offered and busy_o low.
// An accepted operation is taken when req_valid_i, req_ready_o and not flush_i; a result when
// rsp_valid_o, rsp_ready_i and not flush_i.
class fpu_scoreboard;
  localparam int unsigned PipeDepth = dl_fpu_pkg::FpuPipeLatency;
  localparam int unsigned DivSqrtBound = 20;

  dl_tb_report rpt;
  fpu_coverage cov;

  fpu_entry_t  pipe[PipeDepth];  // pipe[k]: k + 1 cycles after acceptance; the last one offered
  bit          pipe_valid[PipeDepth];
  fpu_entry_t  ds;
  bit          ds_valid = 0;
  bit          ds_late_reported = 0;
  bit          prev_waiting = 0;   // a result was offered and neither taken nor flushed
  dl_fpu_rsp_t prev_rsp;

  // Figures
  longint      accepted_pipe = 0;
  longint      accepted_iter = 0;
  longint      results = 0;
  longint      flushed_ops = 0;
  longint      reset_ops = 0;
  longint      hold_cycles = 0;
  longint      pipe_lat_min = 1 << 30;
  longint      pipe_lat_max = 0;
  longint      pipe_lat_exact = 0;    // pipelined results offered FpuPipeLatency cycles after
  longint      iter_lat_min = 1 << 30;
  longint      iter_lat_max = 0;
  longint      offer_cycles_pipe = 0; // cycles a pipelined request was offered (no flush)
  longint      value_errors = 0;

  function new(dl_tb_report rpt, fpu_coverage cov);
    this.rpt = rpt;
    this.cov = cov;
    clear();
  endfunction

  function void clear();
    foreach (pipe_valid[k]) pipe_valid[k] = 0;
    ds_valid = 0;
    ds_late_reported = 0;
    prev_waiting = 0;
  endfunction

  function int unsigned in_flight();
    int unsigned n = ds_valid;
    foreach (pipe_valid[k]) n += pipe_valid[k];
    return n;
  endfunction

  function string describe(fpu_entry_t e);
    return $sformatf("%s rm=%0d a=%08h b=%08h c=%08h tag=%02h", e.req.op.name(), e.req.rm,
                     e.req.a, e.req.b, e.req.c, e.req.tag);
  endfunction

  // The result of an entry, against the reference, when it is first offered.
  function void check_result(ref fpu_entry_t e, dl_fpu_rsp_t rsp, longint cycle);
    bit ok = (rsp.value === e.value) && (rsp.flags === e.flags);
    rpt.check(ok, $sformatf("%s: got %08h flags %05b, expected %08h flags %05b", describe(e),
                            rsp.value, rsp.flags, e.value, e.flags));
    if (!ok) value_errors++;
    e.offered = cycle;
    e.was_offered = 1;
  endfunction

  function void step(fpu_snapshot_t s, longint cycle);
    bit offer_ds = 0;
    bit offer_pipe = 0;
    bit hold;
    bit accept;
    bit take;
    bit ds_taken;
    int unsigned last = PipeDepth - 1;

    if (s.rst_n !== 1'b1) begin
      rpt.check(s.rsp_valid === 1'b0, "rsp_valid_o not low in reset");
      rpt.check(s.busy === 1'b0, "busy_o not low in reset");
      reset_ops += in_flight();
      clear();
      return;
    end

    rpt.check(s.busy === (in_flight() != 0), $sformatf(
              "cycle %0d: busy_o %b with %0d operations in flight or offered", cycle, s.busy,
              in_flight()));

    // The result port.
    if (prev_waiting) begin
      rpt.check((s.rsp_valid === 1'b1) && (s.rsp === prev_rsp), $sformatf(
                "cycle %0d: an offered result (tag %02h) changed or was withdrawn before it was taken",
                cycle, prev_rsp.tag));
    end
    if (s.rsp_valid === 1'b1) begin
      if (ds_valid && (s.rsp.tag === ds.req.tag)) begin
        offer_ds = 1;
        if (!ds.was_offered) begin
          longint lat = cycle - ds.accepted;
          check_result(ds, s.rsp, cycle);
          rpt.check(lat <= DivSqrtBound, $sformatf("%s: result offered %0d cycles after acceptance (bound %0d)",
                                                   describe(ds), lat, DivSqrtBound));
          if (lat < iter_lat_min) iter_lat_min = lat;
          if (lat > iter_lat_max) iter_lat_max = lat;
        end
      end else if (pipe_valid[last] && (s.rsp.tag === pipe[last].req.tag)) begin
        offer_pipe = 1;
        if (!pipe[last].was_offered) begin
          longint lat = cycle - pipe[last].accepted;
          check_result(pipe[last], s.rsp, cycle);
          if (lat < pipe_lat_min) pipe_lat_min = lat;
          if (lat > pipe_lat_max) pipe_lat_max = lat;
          if (lat == PipeDepth) pipe_lat_exact++;
        end
      end else begin
        rpt.check(0, $sformatf("cycle %0d: result with tag %02h offered, none due (%s)", cycle,
                               s.rsp.tag, pipe_valid[last] ?
                               $sformatf("due: %s", describe(pipe[last])) :
                               "no pipelined result due"));
      end
    end else if (s.rsp_valid !== 1'b0) begin
      rpt.check(0, $sformatf("cycle %0d: rsp_valid_o is %b", cycle, s.rsp_valid));
    end
    if (pipe_valid[last] && !offer_pipe && !offer_ds) begin
      rpt.check(0, $sformatf("cycle %0d: pipelined result due and not offered: %s", cycle,
                             describe(pipe[last])));
    end
    if (ds_valid && !ds.was_offered && (cycle - ds.accepted > DivSqrtBound) && !ds_late_reported) begin
      rpt.check(0, $sformatf("%s: no result %0d cycles after acceptance", describe(ds),
                             DivSqrtBound));
      ds_late_reported = 1;
    end

    hold = (s.rsp_valid === 1'b1) && ((s.rsp_ready !== 1'b1) || (offer_ds && pipe_valid[last]));
    ds_taken = offer_ds && (s.rsp_ready === 1'b1);

    // req_ready_o (not in a flush cycle, where nothing is accepted whatever it is).
    if (s.flush !== 1'b1) begin
      if (fpu_is_iterative(s.req.op)) begin
        if (!ds_valid) begin
          rpt.check(s.req_ready === 1'b1, $sformatf(
                    "cycle %0d: req_ready_o low for %s with none in flight", cycle,
                    s.req.op.name()));
        end else if (!ds_taken) begin
          rpt.check(s.req_ready === 1'b0, $sformatf(
                    "cycle %0d: req_ready_o high for %s while %s is in flight or waits", cycle,
                    s.req.op.name(), describe(ds)));
        end
      end else begin
        rpt.check(s.req_ready === !hold, $sformatf(
                  "cycle %0d: req_ready_o %b for %s, pipeline %s", cycle, s.req_ready,
                  s.req.op.name(), hold ? "holds" : "moves"));
        if (s.req_valid === 1'b1) offer_cycles_pipe++;
      end
    end

    accept = (s.req_valid === 1'b1) && (s.req_ready === 1'b1) && (s.flush !== 1'b1);
    take = (s.rsp_valid === 1'b1) && (s.rsp_ready === 1'b1) && (s.flush !== 1'b1);

    if (s.flush === 1'b1) begin
      flushed_ops += in_flight();
      clear();
      return;
    end

    if (take) begin
      fpu_entry_t e = offer_ds ? ds : pipe[last];
      results++;
      if (offer_ds || offer_pipe) begin
        cov.sample(fpu_ref_op(e.req.op), int'(e.req.rm), e.req.a, e.req.b, e.req.c, e.value,
                   e.flags);
      end
      if (offer_ds) ds_valid = 0;
      else if (offer_pipe) pipe_valid[last] = 0;
    end
    prev_waiting = (s.rsp_valid === 1'b1) && !take;
    prev_rsp = s.rsp;

    if (hold) begin
      hold_cycles++;
    end else begin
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
      e.was_offered = 0;
      if (fpu_is_iterative(s.req.op)) begin
        accepted_iter++;
        ds = e;
        ds_valid = 1;
        ds_late_reported = 0;
      end else begin
        accepted_pipe++;
        pipe[0] = e;
        pipe_valid[0] = 1;
      end
    end
  endfunction

  function void summary();
    $display("fpu scoreboard: %0d pipelined and %0d divide/sqrt operations accepted, %0d results checked, %0d dropped by flush, %0d by reset, %0d hold cycles",
             accepted_pipe, accepted_iter, results, flushed_ops, reset_ops, hold_cycles);
    if (results != 0) begin
      $display("fpu latency: pipelined %0d .. %0d cycles (%0d results at FpuPipeLatency = %0d), divide/sqrt %0d .. %0d cycles (bound %0d)",
               pipe_lat_min, pipe_lat_max, pipe_lat_exact, PipeDepth, iter_lat_min,
               iter_lat_max, DivSqrtBound);
    end
  endfunction
endclass
