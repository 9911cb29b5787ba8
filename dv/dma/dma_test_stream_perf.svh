// dma_test_stream_perf: throughput of a stream of 64 back-to-back 1D descriptors of 256 bytes
// on channel 0 (`make perf_dma_stream`), memory latency 96 core cycles (the requirement's 120
// fabric cycles without the clock crossings), no backpressure, scratchpad grants in every
// cycle, register responses taken at once and accesses back to back. Four streams: scratchpad
// to scratchpad, fabric to scratchpad, scratchpad to fabric (source and destination on
// 256-byte boundaries), and the three directions in random order at random byte alignments.
// Each figure is destination words per core cycle from the stream's first destination write
// (scratchpad word write or W beat) to its last, and from the first push (CH_PUSH written)
// to the last write, the measure of the DMA document's estimate; the channel's thread keeps
// DescDepth descriptors pushed ahead of the entries it has taken. Every descriptor is checked
// against the model like every other test's. The DMA document (Performance) states no target
// for these streams (its figures for them are estimates), so no figure fails the test; the
// figures are printed with FIGURE.
class dma_test_stream_perf extends dma_test;
  localparam int unsigned Descs = 64;
  localparam int unsigned Len = 256;
  real rate[4];
  string what[4];

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(dma_cfg cfg);
    cfg.ready_pct         = 100;
    cfg.gap_pct           = 0;
    cfg.lat_min           = 96;
    cfg.lat_max           = 96;
    cfg.reorder           = 1'b0;
    cfg.interleave_pct    = 0;
    cfg.spm_gnt_pct       = 100;
    cfg.same_class        = 1'b1;
    cfg.reg_rsp_ready_pct = 100;
    cfg.pct_cross         = 0;
  endfunction

  // One stream; mode 0..2: direction 3, 0, 1 aligned; mode 3: mixed, any alignment.
  task run_stream(dma_env env, int unsigned mode, output real words_per_cycle);
    int unsigned issued;
    longint      spm_w0;
    longint      fab_b0;
    longint      first;
    longint      last;
    longint      words;
    longint      start;
    string       preset;
    int unsigned dirs[3];
    int unsigned spm_n;
    int unsigned fab_n;
    dirs[0] = 3;
    dirs[1] = 0;
    dirs[2] = 1;
    issued  = 0;
    start   = -1;
    spm_w0  = env.spm.write_words;
    fab_b0  = env.mem[0].mon.write_beats;
    spm_n   = 0;
    fab_n   = 0;
    env.spm.first_write = -1;
    env.w_first         = -1;
    while ((issued < Descs) || (env.inflight[0].size() > 0)) begin
      bit took;
      bit pushed;
      pushed = 1'b0;
      if ((issued < Descs) && (env.inflight[0].size() < dma_regs::DescDepth)) begin
        dma_desc     d;
        int unsigned dir;
        dir = (mode < 3) ? dirs[mode] : dirs[$urandom_range(2)];
        d   = env.gen_stream_desc(0, dir, Len, mode < 3, Len);
        if (d != null) begin
          bit ok;
          env.push_fast(d, ok);
          env.rpt.check(ok, $sformatf("stream push refused: %s", d.sprint()));
          if (ok) begin
            if (start < 0) start = d.push_cycle;
            issued++;
            pushed = 1'b1;
          end else begin
            env.free_slot(d);
          end
        end
      end
      env.poll(0, took);
      if (!took && !pushed) env.wait_cycles(1);
    end
    // the last writes have their responses before the entries, so the counts are final
    words = (env.spm.write_words - spm_w0) +
            (env.mem[0].mon.write_beats - fab_b0) * longint'(env.cfg.beat_bytes / 4);
    // the port model counts the edge before the falling edge it works at, the event monitor
    // the edge's own count (ctrl.cycle): one apart
    if (env.spm.first_write < 0) begin
      first = env.w_first;
      last  = env.w_last;
    end else if (env.w_first < 0) begin
      first = env.spm.first_write + 1;
      last  = env.spm.last_write + 1;
    end else begin
      first = (env.spm.first_write + 1 < env.w_first) ? env.spm.first_write + 1 : env.w_first;
      last  = (env.spm.last_write + 1 > env.w_last) ? env.spm.last_write + 1 : env.w_last;
    end
    words_per_cycle = real'(words) / real'(last - first + 1);
    preset = "board-mgmt";
    if (env.cfg.preset == 0) preset = "flow-offload";
    $display("%s", $sformatf({"FIGURE dma stream %s, %s: %0d descriptors of %0d bytes on ",
                              "one channel, %0d words in %0d cycles from the first to the last ",
                              "write: %0.2f words per core cycle; %0d cycles from the first ",
                              "push: %0.2f"}, preset, what[mode], Descs, Len, words,
                             last - first + 1,
                             words_per_cycle, last - start + 1,
                             real'(words) / real'(last - start + 1)));
  endtask

  virtual task body(dma_env env);
    what[0] = "scratchpad->scratchpad";
    what[1] = "fabric->scratchpad";
    what[2] = "scratchpad->fabric";
    what[3] = "mixed directions, any alignment";
    env.reg_drv.back_to_back = 1'b1;
    for (int unsigned m = 0; m < 4; m++) begin
      run_stream(env, m, rate[m]);
      env.wait_cycles(50);
    end
  endtask

  virtual function void check(dma_env env);
    super.check(env);
    env.rpt.check(env.status_count[1] == 4 * Descs,
                  $sformatf("%0d of %0d descriptors OK", env.status_count[1], 4 * Descs));
    foreach (rate[m]) env.rpt.check(rate[m] > 0.0, $sformatf("no rate for %s", what[m]));
  endfunction
endclass
