// dma_test_stream: a stream of back-to-back 1D descriptors of 256 bytes on every channel at
// once (descs per channel, 64 by default): fabric to scratchpad, scratchpad to fabric and
// scratchpad to scratchpad in random order (three in five fabric to scratchpad), source and
// destination at any byte alignment.
// Each channel's thread keeps DescDepth descriptors pushed ahead of the entries it has
// taken, so the next descriptor is always queued while the current one drains (the DMA
// document's channel sequencing decides how far they overlap; the checks do not depend on
// it). Every completion entry against the model in push order (status, REGION, tag), one
// event per entry, both final images against the model. Variant "stream_abort": one abort per
// channel at a random point of its stream (after a random descriptor, a random number of
// cycles later); pushes refused while ABORTING are pushed again once it clears; the
// descriptors pending at the abort end OK or ABORTED (once one ends ABORTED, the later ones
// of that abort too: the model), and every descriptor pushed after it ends OK.
class dma_test_stream extends dma_test;
  int unsigned per_channel = 64;
  int unsigned len = 256;
  int unsigned abort_after[];  // per channel: abort after this many accepted pushes
  int unsigned aborted_at[];   // per channel: pushes accepted when the abort was written
  int unsigned dir_count[4];

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(dma_cfg cfg);
    cfg.same_class        = 1'b1;
    cfg.reg_rsp_ready_pct = 100;
    cfg.lat_min           = 10;
    cfg.lat_max           = 100;
    cfg.ready_pct         = 90;
    cfg.gap_pct           = 5;
    cfg.spm_gnt_pct       = 85;
    cfg.descs             = 64;
    cfg.pct_cross         = 10;
  endfunction

  // A random direction: fabric to scratchpad (three in five: consecutive fabric-to-scratchpad
  // descriptors are the ones that overlap, DMA document, Descriptor sequencing and overlap),
  // scratchpad to fabric, scratchpad to scratchpad.
  function int unsigned pick_dir();
    case ($urandom_range(4))
      0, 1, 2: return 0;
      3: return 1;
      default: return 3;
    endcase
  endfunction

  task channel_stream(dma_env env, int unsigned ch);
    int unsigned issued;
    bit          abort_done;
    issued     = 0;
    abort_done = (name != "stream_abort");
    while ((issued < per_channel) || (env.inflight[ch].size() > 0)) begin
      bit took;
      bit pushed;
      pushed = 1'b0;
      if ((issued < per_channel) && (env.inflight[ch].size() < dma_regs::DescDepth)) begin
        dma_desc d;
        int unsigned dir;
        dir = pick_dir();
        d   = env.gen_stream_desc(ch, dir, len, 1'b0);
        if (d != null) begin
          bit ok;
          env.push_fast(d, ok);
          if (ok) begin
            issued++;
            dir_count[dir]++;
            pushed = 1'b1;
          end else begin
            env.free_slot(d);
          end
        end
      end
      if (!abort_done && (issued >= abort_after[ch])) begin
        abort_done = 1'b1;
        fork
          begin
            int unsigned at;
            env.wait_cycles($urandom_range(150));
            while ((env.inflight[ch].size() == 0) && (issued < per_channel)) begin
              env.wait_cycles(1);
            end
            at = issued;
            if (env.inflight[ch].size() > 0) begin
              env.abort(ch);
              aborted_at[ch] = at;
            end
          end
        join_none
      end
      env.poll(ch, took);
      if (!took && !pushed) env.wait_cycles($urandom_range(4, 1));
    end
  endtask

  virtual task body(dma_env env);
    per_channel = env.cfg.descs;
    abort_after = new[env.cfg.active_channels];
    aborted_at  = new[env.cfg.active_channels];
    foreach (abort_after[ch]) abort_after[ch] = $urandom_range(per_channel - 8, 4);
    env.reg_drv.back_to_back = 1'b1;
    fork
      begin
        for (int unsigned ch = 0; ch < env.cfg.active_channels; ch++) begin
          automatic int unsigned k = ch;
          fork
            channel_stream(env, k);
          join_none
        end
        wait fork;
      end
    join
    if (name == "stream_abort") begin
      foreach (aborted_at[ch]) begin
        $display("stream: channel %0d aborted after %0d of %0d pushes", ch, aborted_at[ch],
                 per_channel);
      end
    end
    $display("stream: directions f2s %0d s2f %0d s2s %0d, %0d pushes refused while aborting",
             dir_count[0], dir_count[1], dir_count[3], env.fast_refused);
  endtask

  virtual function void check(dma_env env);
    int unsigned want;
    super.check(env);
    want = per_channel * env.cfg.active_channels;
    env.rpt.check((env.done == want) && (env.pushed == want),
                  $sformatf("%0d statuses for %0d descriptors pushed, %0d expected", env.done,
                            env.pushed, want));
    for (int dir = 0; dir < 4; dir++) begin
      if (dir == 2) continue;
      env.rpt.check(dir_count[dir] > 0, $sformatf("no descriptor of direction %0d", dir));
    end
    if (name == "stream_abort") begin
      env.rpt.check(env.aborts == env.cfg.active_channels,
                    $sformatf("%0d aborts on %0d channels", env.aborts,
                              env.cfg.active_channels));
      env.rpt.check(env.status_count[4] > 0, "no ABORTED status");
      env.rpt.check(env.status_count[1] > 0, "no OK status");
      env.rpt.check(env.status_count[1] + env.status_count[4] == env.done,
                    "a status other than OK or ABORTED without an error injected");
    end else begin
      env.rpt.check(env.status_count[1] == env.done,
                    $sformatf("%0d of %0d descriptors OK without any fault injected",
                              env.status_count[1], env.done));
    end
  endfunction
endclass
