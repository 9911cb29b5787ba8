// dma_test_urgent: the port engine serves urgent-class channels first (DMA document, Scratchpad
// port engine: round-robin among the requesting channels, urgent-class channels first).
// Channel 0 has class 0 (urgent), channel 1 class 1; both copy 4 KiB from the fabric into the
// scratchpad at the same time (write beats), then 4 KiB from the scratchpad into the fabric
// (read beats), while the word ports grant a quarter of the cycles, so that the engine, not
// the fabric, limits both. Until channel 0's completion event, channel 1 may have only a small
// share of the words (its beats accepted while channel 0 had none ready); with plain
// round-robin it would have about half. Needs two channels (flow-offload).
class dma_test_urgent extends dma_test;
  localparam real MaxShare = 0.15;

  longint urgent_words[2];  // write phase, read phase
  longint other_words[2];

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(dma_cfg cfg);
    cfg.ready_pct      = 100;
    cfg.gap_pct        = 0;
    cfg.lat_min        = 4;
    cfg.lat_max        = 4;
    cfg.reorder        = 1'b0;
    cfg.interleave_pct = 0;
    cfg.spm_gnt_pct    = 25;
  endfunction

  virtual task body(dma_env env);
    dma_desc d[2];
    bit      ok;
    int      slot;
    if (env.cfg.channels < 2) begin
      env.rpt.error("the urgent-first test needs two channels");
      return;
    end
    env.regs.ch_class[0] = 2'd0;
    env.regs.ch_class[1] = 2'd1;
    env.spm.ch_class[0]  = 2'd0;
    env.spm.ch_class[1]  = 2'd1;
    env.regs.setup(env.setup_src());
    for (int phase = 0; phase < 2; phase++) begin
      longint u0;
      longint o0;
      u0 = (phase == 0) ? env.spm.owner_writes[0] : env.spm.owner_reads[0];
      o0 = (phase == 0) ? env.spm.owner_writes[1] : env.spm.owner_reads[1];
      for (int c = 1; c >= 0; c--) begin
        d[c]      = new();
        d[c].ch   = c;
        d[c].len  = env.spm_slot_bytes;
        d[c].rows = 1;
        if (phase == 0) begin
          slot     = env.alloc_spm_slot();
          d[c].src = dma_env::FabSrc + 32'h2000 * c;
          d[c].dst = dl_pkg::SpmBase + env.cfg.spm_bytes / 2 + slot * env.spm_slot_bytes;
          d[c].slot = 1000 + slot;
          env.spm_slot_busy[slot] = 1'b1;
          env.own_spm_slot(slot, c);
        end else begin
          // from the channel's own part of the scratchpad's lower half
          slot      = env.alloc_fab_slot();
          d[c].src  = dl_pkg::SpmBase + c * env.src_part;
          d[c].dst  = dma_env::FabDst + slot * dma_env::FabSlotBytes;
          d[c].slot = slot;
          env.fab_slot_busy[slot] = 1'b1;
        end
        env.push(d[c], ok);
        env.rpt.check(ok, $sformatf("channel %0d: descriptor not pushed", c));
      end
      // until channel 0 ends
      while (!env.ctrl.event_pulse[0]) @(negedge env.ctrl.clk_i);
      urgent_words[phase] = ((phase == 0) ? env.spm.owner_writes[0] : env.spm.owner_reads[0]) - u0;
      other_words[phase]  = ((phase == 0) ? env.spm.owner_writes[1] : env.spm.owner_reads[1]) - o0;
      $display("%s: urgent channel done with %0d of its words, %0d of the other channel's",
               (phase == 0) ? "write beats" : "read beats ", urgent_words[phase],
               other_words[phase]);
      for (int c = 0; c < 2; c++) begin
        bit took;
        took = 1'b0;
        while (!took) begin
          env.poll(c, took);
          if (!took) env.wait_cycles(20);
        end
      end
    end
  endtask

  virtual function void check(dma_env env);
    super.check(env);
    for (int phase = 0; phase < 2; phase++) begin
      string kind;
      kind = (phase == 0) ? "write" : "read";
      env.rpt.check(urgent_words[phase] == longint'(env.spm_slot_bytes / 4),
                    $sformatf("urgent channel: %0d %s words at its completion",
                              urgent_words[phase], kind));
      env.rpt.check(real'(other_words[phase]) <= MaxShare * real'(urgent_words[phase]),
                    $sformatf({"the non-urgent channel had %0d %s words while the urgent ",
                               "channel had %0d (at most %0.0f%% allowed)"}, other_words[phase],
                              kind, urgent_words[phase], 100.0 * MaxShare));
    end
  endfunction
endclass
