// dma_test_perf: throughput of one 2D descriptor on channel 0 with a fixed memory latency, no
// backpressure and scratchpad grants in every cycle: fabric to scratchpad (words written into
// the scratchpad per cycle, from the first to the last write), then scratchpad to fabric
// (words of W data per cycle, from the first to the last W beat). At flow-offload the copy is
// 64 KiB (the scratchpad's upper half), at board-mgmt half its 4 KiB scratchpad. The
// descriptors' data are checked against the model like every other test's. The figure lines
// start with FIGURE; the unit bench runs clk_core only, so its latency is in core cycles. At
// flow-offload both fabric->scratchpad copies must reach 3.5 words per cycle.
class dma_test_perf extends dma_test;
  real f2s_rate;
  real f2s_unaligned;
  real s2f_rate;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(dma_cfg cfg);
    cfg.ready_pct      = 100;
    cfg.gap_pct        = 0;
    cfg.lat_min        = 96;
    cfg.lat_max        = 96;
    cfg.reorder        = 1'b0;
    cfg.interleave_pct = 0;
    cfg.spm_gnt_pct    = 100;
    cfg.same_class     = 1'b1;
  endfunction

  task run_one(dma_env env, dma_desc d, output longint cycles);
    bit     ok;
    bit     took;
    longint start;
    start = env.ctrl.cycle;
    env.push(d, ok);
    took = 1'b0;
    while (!took) begin
      env.wait_cycles(16);
      env.poll(0, took);
    end
    cycles = env.ctrl.cycle - start;
  endtask

  virtual task body(dma_env env);
    dma_desc     d;
    longint      cycles;
    int unsigned bytes;
    int unsigned rows;
    longint      w0;
    longint      first;
    longint      last;
    bytes = (env.cfg.spm_bytes >= 131072) ? 65536 : env.cfg.spm_bytes / 2;
    rows  = (bytes >= 65536) ? 64 : 8;
    // fabric -> scratchpad: rows of bytes/rows, source rows 64 bytes apart beyond their length
    d            = new();
    d.ch         = 0;
    d.rows       = rows;
    d.len        = bytes / rows;
    d.src_stride = d.len + 64;
    d.dst_stride = d.len;
    d.src        = dma_env::FabSrc;
    d.dst        = dl_pkg::SpmBase + env.cfg.spm_bytes / 2;
    w0           = env.spm.write_words;
    env.spm.first_write = -1;
    run_one(env, d, cycles);
    first    = env.spm.first_write;
    last     = env.spm.last_write;
    f2s_rate = real'(env.spm.write_words - w0) / real'(last - first + 1);
    $display("%s", $sformatf({"FIGURE dma unit fabric->scratchpad: %0d bytes (%0d rows), %0d ",
                              "words in %0d cycles: %0.2f words per cycle (descriptor %0d ",
                              "cycles)"}, bytes, rows, env.spm.write_words - w0,
                             last - first + 1, f2s_rate, cycles));
    // fabric -> scratchpad again in rows of 256 bytes from a source 3 bytes past a beat boundary
    // (the realigner's one extra source beat per row, the bursts split by the shift)
    d            = new();
    d.ch         = 0;
    d.rows       = bytes / 256;
    d.len        = 256;
    d.src_stride = 256 + 64;
    d.dst_stride = 256;
    d.src        = dma_env::FabSrc + 32'h3;
    d.dst        = dl_pkg::SpmBase + env.cfg.spm_bytes / 2;
    w0           = env.spm.write_words;
    env.spm.first_write = -1;
    run_one(env, d, cycles);
    first    = env.spm.first_write;
    last     = env.spm.last_write;
    f2s_unaligned = real'(env.spm.write_words - w0) / real'(last - first + 1);
    $display("%s", $sformatf({"FIGURE dma unit fabric->scratchpad, unaligned source: %0d bytes ",
                              "(%0d rows of 256), %0d words in %0d cycles: %0.2f words per ",
                              "cycle (descriptor %0d cycles)"}, bytes, d.rows,
                             env.spm.write_words - w0, last - first + 1, f2s_unaligned, cycles));
    // scratchpad -> fabric: the scratchpad's lower half into the fabric destination area
    d            = new();
    d.ch         = 0;
    d.rows       = rows;
    d.len        = bytes / rows;
    d.src_stride = d.len;
    d.dst_stride = d.len + 32;
    d.src        = dl_pkg::SpmBase;
    d.dst        = dma_env::FabDst;
    begin
      longint wb0;
      wb0 = env.mem[0].mon.write_beats;
      env.w_first = -1;
      run_one(env, d, cycles);
      s2f_rate = real'((env.mem[0].mon.write_beats - wb0) * (env.cfg.beat_bytes / 4)) /
                 real'(env.w_last - env.w_first + 1);
      $display("%s", $sformatf({"FIGURE dma unit scratchpad->fabric: %0d bytes, %0d W beats ",
                                "in %0d cycles: %0.2f words per cycle (descriptor %0d cycles)"},
                               bytes, env.mem[0].mon.write_beats - wb0,
                               env.w_last - env.w_first + 1, s2f_rate, cycles));
    end
  endtask

  virtual function void check(dma_env env);
    super.check(env);
    env.rpt.check(env.status_count[1] == 3, $sformatf("%0d of 3 descriptors OK",
                                                      env.status_count[1]));
    env.rpt.check(f2s_rate > 0.0, "no scratchpad write measured");
    // At flow-offload the R channel is the limit of both copies (DMA document, Performance):
    // 64 / 64 and 16 / 17 beats per cycle, 4.0 and 3.76 words; the requirements' 3.5 holds
    // at the unit's memory latency of 96 core cycles.
    if (env.cfg.beat_bytes == 16) begin
      env.rpt.check(f2s_rate >= 3.5, $sformatf("fabric->scratchpad %0.2f words per cycle",
                                               f2s_rate));
      env.rpt.check(f2s_unaligned >= 3.5,
                    $sformatf("fabric->scratchpad from an unaligned source %0.2f words per cycle",
                              f2s_unaligned));
    end
    env.rpt.check(s2f_rate > 0.0, "no fabric write measured");
  endfunction
endclass
