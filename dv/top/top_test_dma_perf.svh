// top_test_dma_perf: the requirement's DMA figure at the top level (Performance targets: a
// 64 KiB 2D DMA copy with 120 fabric-cycle memory latency writes at least 3.5 words per core
// cycle). The cores run their programs first and end; then the fabric memory answers every
// read after exactly 120 fabric cycles with no backpressure, and channel 0 copies 64 rows of
// 1 KiB from the fabric into the scratchpad (rows 2 KiB apart, 512 bytes into each 2 KiB, so
// that the cores' checked scratchpad words are not touched). The figure is the words written
// into the scratchpad by the DMA word ports, from the channel's first AR to the last word
// written, per core cycle; the test fails below 3.5 at flow-offload. Beside it, the same
// bytes from the scratchpad back into the fabric: the W data words per core cycle from the
// channel's first scratchpad read to its last W beat (reported, no target). At board-mgmt the
// copies are 512 bytes into the host's region (figures reported only). With a source offset
// (test dma_perf_unaligned) every source row starts that many bytes past a beat boundary.
// Data and entries are checked against the DMA model like every DMA test's.
class top_test_dma_perf extends top_test_dma_base;
  localparam real Target = 3.5;

  real         f2s_rate;
  real         s2f_rate;
  int unsigned src_offset;  // bytes past a beat boundary of the fabric source (0: aligned rows)

  function new(top_cfg cfg, int unsigned src_offset = 0);
    super.new(cfg);
    count_events     = 1'b1;
    this.src_offset  = src_offset;
  endfunction

  // One descriptor on channel 0; counts the DMA's scratchpad words (write or read words) and
  // the channel's W beats from its start event to the completion event. start: the cycle of
  // the first AR (f2s) or of the first scratchpad read word (s2f).
  task run_one(dma_desc d, bit f2s, output longint start, output longint last,
               output longint words);
    bit     ok;
    longint deadline;
    start = -1;
    last  = -1;
    words = 0;
    push(d, ok);
    dma_rpt.check(ok, $sformatf("measurement descriptor not pushed: %s", d.sprint()));
    deadline = env.ctrl.cycle + 200000;
    forever begin
      @(negedge dma.clk_i);
      if (start < 0) begin
        if (f2s ? dma.s_ar_hs[0] : (dma.s_spm_rd != '0)) start = env.ctrl.cycle - 1;
      end
      if (f2s) begin
        for (int unsigned p = 0; p < 4; p++) begin
          if (dma.s_spm_wr[p]) begin
            words++;
            last = env.ctrl.cycle - 1;
          end
        end
      end else if (dma.s_w_hs[0]) begin
        words += beat_bytes / 4;
        last = env.ctrl.cycle - 1;
      end
      if (dma.s_event_pulse[0] || (env.ctrl.cycle > deadline)) break;
    end
    drain(0, 2000);
  endtask

  virtual task body();
    dma_desc     d;
    longint      start;
    longint      last;
    longint      words;
    bit          full;
    int unsigned rows;
    int unsigned len;
    logic [31:0] spm_base;
    env.boot();
    dma_start();
    env.wait_cores();
    // the fabric memory of the measurement
    env.mem_cfg.set_latency(120, 120);
    env.mem_cfg.set_backpressure(100, 0);
    env.mem_cfg.reorder        = 1'b0;
    env.mem_cfg.interleave_pct = 0;
    while (env.mem.drv.outstanding() != 0) @(posedge env.ctrl.clk_core_i);
    full     = cfg.spm_bytes >= 131072;
    rows     = full ? 64 : 4;
    len      = full ? 1024 : 128;
    spm_base = full ? dl_pkg::SpmBase + 32'd512 : cfg.spm_host();
    // the destination bytes are the DMA model's to check
    for (int unsigned r = 0; r < rows; r++) begin
      for (int unsigned b = 0; b < len; b++) begin
        dl_cluster_model_spm_forget(env.host_sb.model,
                                    int'(spm_base + r * (full ? 2048 : len) + b - dl_pkg::SpmBase));
      end
    end
    // fabric -> scratchpad
    d            = new();
    d.ch         = 0;
    d.rows       = rows;
    d.len        = len;
    d.src        = FabSrc + src_offset;
    d.src_stride = len + 64;
    d.dst        = spm_base;
    d.dst_stride = full ? 2048 : len;
    run_one(d, 1'b1, start, last, words);
    f2s_rate = (last > start) ? real'(words) / real'(last - start + 1) : 0.0;
    $display("%s", $sformatf({"FIGURE dma fabric->scratchpad%s: %0d bytes in %0d rows, ",
                              "120 fabric-cycle memory ",
              "latency: %0d words written in %0d core cycles from the first AR to the last ",
              "word: %0.3f words per core cycle (target >= %0.1f at flow-offload)"},
             (src_offset != 0) ? $sformatf(" (source %0d bytes past a beat boundary)", src_offset)
                               : "", rows * len, rows, words, last - start + 1, f2s_rate,
             Target));
    dma_rpt.check(words == longint'(rows * len / 4),
                  $sformatf("%0d scratchpad words written for %0d bytes", words, rows * len));
    if (full) begin
      dma_rpt.check(f2s_rate >= Target,
                    $sformatf("DMA fabric->scratchpad %0.3f words per core cycle, target %0.1f",
                              f2s_rate, Target));
    end
    // scratchpad -> fabric, the same bytes into the fabric destination area
    d            = new();
    d.ch         = 0;
    d.rows       = rows;
    d.len        = len;
    d.src        = spm_base;
    d.src_stride = full ? 2048 : len;
    d.dst        = FabDst;
    d.dst_stride = len;
    run_one(d, 1'b0, start, last, words);
    s2f_rate = (last > start) ? real'(words) / real'(last - start + 1) : 0.0;
    $display("%s", $sformatf({"FIGURE dma scratchpad->fabric: %0d bytes in %0d rows: ",
                              "%0d W data words in %0d ",
              "core cycles from the first scratchpad read to the last W beat: %0.3f words per ",
              "core cycle (no target)"}, rows * len, rows, words, last - start + 1, s2f_rate));
    dma_rpt.check(words == longint'(rows * len / 4),
                  $sformatf("%0d W data words for %0d bytes", words, rows * len));
    dma_check_end();
    dma_rpt.check(status_count[dma_regs::StatusOk] == 2,
                  $sformatf("%0d of the 2 descriptors OK", status_count[dma_regs::StatusOk]));
  endtask
endclass
