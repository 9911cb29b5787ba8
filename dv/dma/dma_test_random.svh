// dma_test_random: constrained-random descriptors on every channel at once, all four
// directions, 1D and 2D, any alignment, lengths from one byte, 4 KiB crossings, under AXI
// latency, backpressure, reordering across IDs and beat interleaving and random scratchpad
// grant delays. Variants by name: "random" (the mix), "small" (short and unaligned, many 4 KiB
// crossings), "twod" (2D only), "bp" (heavy backpressure, long latency, long stalls of single
// scratchpad word ports), "tails" (2D at long latency with reordering and heavy interleaving: rows
// of any alignment end in short bursts, which the read credit counts in beats, so a channel
// must have had more read bursts outstanding than it has read IDs, DMA document, Bursts in
// flight). Random interrupt enables (the level checked at the end; with every enable off it
// must stay low throughout).
class dma_test_random extends dma_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(dma_cfg cfg);
    case (name)
      "small": begin
        cfg.pct_small = 70;
        cfg.pct_cross = 60;
        cfg.pct_2d    = 20;
      end
      "twod": begin
        cfg.pct_2d    = 100;
        cfg.pct_cross = 40;
      end
      "tails": begin
        cfg.pct_2d         = 100;
        cfg.pct_small      = 10;
        cfg.ready_pct      = 100;
        cfg.gap_pct        = 0;
        cfg.lat_min        = 80;
        cfg.lat_max        = 160;
        cfg.reorder        = 1'b1;
        cfg.interleave_pct = 70;
      end
      "bp": begin
        cfg.ready_pct      = 35;
        cfg.gap_pct        = 50;
        cfg.lat_min        = 20;
        cfg.lat_max        = 150;
        cfg.interleave_pct = 70;
        cfg.spm_gnt_pct    = 30;
        cfg.spm_stall_ppm  = 3000;
        cfg.reg_rsp_ready_pct = 30;
      end
      default: cfg.irq_en_pct = 50;
    endcase
  endfunction

  virtual function void check(dma_env env);
    super.check(env);
    env.rpt.check(env.status_count[1] == env.done,
                  $sformatf("%0d of %0d descriptors OK without any fault injected",
                            env.status_count[1], env.done));
    env.rpt.check((env.done == env.pushed) && (env.pushed >= env.cfg.descs),
                  $sformatf("%0d statuses for %0d descriptors pushed (%0d asked)", env.done,
                            env.pushed, env.cfg.descs));
    if (name == "tails") begin
      int unsigned most;
      most = 0;
      foreach (env.rules[ch]) begin
        most = (env.rules[ch].max_reads_open > most) ? env.rules[ch].max_reads_open : most;
      end
      env.rpt.check(most > env.cfg.bursts,
                    $sformatf("at most %0d read bursts outstanding on a channel of %0d read IDs",
                              most, env.cfg.bursts));
    end
    if ((name == "twod") || (name == "tails")) begin
      env.rpt.check(env.descs_2d == env.pushed, $sformatf("a 1D descriptor in %s", name));
    end
    else begin
      env.rpt.check(env.descs_2d > 0, "no 2D descriptor");
    end
    env.rpt.check(env.crossings > 0, "no descriptor crossed a 4 KiB boundary");
    env.rpt.check(env.short_descs > 0, "no descriptor of at most 16 bytes");
    for (int dir = 0; dir < 4; dir++) begin
      env.rpt.check(env.dirs[dir] > 0, $sformatf("no descriptor of direction %0d", dir));
    end
    // every alignment: nearly all source/destination offset pairs of a beat (the long runs)
    if (name == "random" || name == "small") begin
      env.rpt.check(env.align_pairs() * 100 >= 95 * env.cfg.beat_bytes * env.cfg.beat_bytes,
                    $sformatf("%0d of %0d source/destination offset pairs", env.align_pairs(),
                              env.cfg.beat_bytes * env.cfg.beat_bytes));
    end
  endfunction
endclass
