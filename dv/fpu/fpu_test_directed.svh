// fpu_test_directed: the directed special values crossed over operations and modes
// (fpu_seq_directed), at full rate with no backpressure and no flush: every pipelined
// operation is accepted in the cycle it is offered unless a divide or square root result takes
// the port, so the run also measures the pipelined latency (FpuPipeLatency = 4) and the
// throughput (one per cycle), both checked here, and the divide/sqrt latency (at most 20).
class fpu_test_directed extends fpu_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(fpu_cfg cfg);
    cfg.gap_pct = 0;
    cfg.bp_pct = 0;
    cfg.flush_permille = 0;
    cfg.full_rate = 1;
  endfunction

  virtual function fpu_sequence make_sequence(fpu_cfg cfg, fpu_stim stim);
    fpu_seq_directed s = new(stim, cfg.fused_c_count, 2000);
    return s;
  endfunction

  virtual function void check(fpu_env env);
    fpu_scoreboard sb = env.sb;
    super.check(env);
    // Throughput: every pipelined request offered was accepted in a cycle where the pipeline
    // moved; with no backpressure it holds only for a divide/sqrt result taking the port.
    $display($sformatf({"fpu throughput: %0d pipelined operations accepted in %0d cycles offering ",
              "one, %0d hold cycles"},
             sb.accepted_pipe, sb.offer_cycles_pipe, sb.hold_cycles));
    env.rpt.check(sb.accepted_pipe + sb.hold_cycles >= sb.offer_cycles_pipe,
                  "a pipelined request waited in a cycle where the pipeline moved");
    env.rpt.check(sb.pipe_lat_min == dl_fpu_pkg::FpuPipeLatency, $sformatf(
                  "shortest pipelined latency %0d, FpuPipeLatency is %0d", sb.pipe_lat_min,
                  dl_fpu_pkg::FpuPipeLatency));
    // Each divide/sqrt result that takes the port delays at most the four pipelined operations
    // behind it; every other pipelined result comes exactly FpuPipeLatency cycles after it went in.
    env.rpt.check(sb.accepted_pipe - sb.pipe_lat_exact <= 4 * sb.accepted_iter, $sformatf(
                  "%0d of %0d pipelined results later than FpuPipeLatency without backpressure",
                  sb.accepted_pipe - sb.pipe_lat_exact, sb.accepted_pipe));
    env.rpt.check(sb.accepted_iter > 0, "no divide or square root ran");
  endfunction
endclass
