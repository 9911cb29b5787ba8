// top_test_dma_reset: a cluster reset while DMA descriptors are in flight. The DMA streams of
// top_test_dma run beside the cores; once core 0 has retired a third of its program the
// streams stop pushing (their register accesses end) and rst_ni is asserted while every
// channel still has descriptors in the pipeline. The DMA model forgets the destinations of
// every descriptor without an entry. After the reset every channel reads its reset CH_STATUS
// and CH_DONE_HEAD, the host sets the channels up and boots the cores again, the streams run
// once more to their end, and the end checks (entries, one event per entry since the reset,
// fabric and scratchpad bytes) and every core against Spike follow.
class top_test_dma_reset extends top_test_dma;
  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  task run_streams();
    fork
      begin
        for (int unsigned ch = 0; ch < channels; ch++) begin
          automatic int unsigned k = ch;
          fork
            channel_stream(k);
          join_none
        end
        wait fork;
      end
    join
  endtask

  virtual task body();
    longint      target;
    int unsigned held;
    logic [1:0]  resp;
    dma_setup();
    env.boot();
    target = env.mon[0].sb.expected.size() / 3;
    fork
      run_streams();
      begin
        while (env.mon[0].retired < target) @(posedge env.ctrl.clk_core_i);
        stop_streams = 1'b1;
      end
    join
    held = 0;
    foreach (inflight[ch]) held += inflight[ch].size();
    dma_rpt.check(held > 0, "no DMA descriptor in flight at the reset");
    $display("reset at cycle %0d with %0d DMA descriptors without an entry", env.ctrl.cycle,
             held);
    env.reset_cluster(6 + $urandom_range(10));
    model.reset();
    foreach (inflight[ch]) begin
      foreach (inflight[ch][i]) free_slot(inflight[ch][i]);
      inflight[ch].delete();
      events[ch]  = 0;
      entries[ch] = 0;
    end
    repeat (50) @(posedge env.ctrl.clk_core_i);
    foreach (env.mon[c]) env.mon[c].restart();
    for (int unsigned ch = 0; ch < channels; ch++) begin
      logic [31:0] v;
      bit          err;
      regs.rd(src, dma_regs::ch_reg(ch, dma_regs::ChStatus), v, err);
      dma_rpt.check(!err && (v == 32'h0004_0000),
                    $sformatf("channel %0d: CH_STATUS %h after the reset", ch, v));
      regs.rd(src, dma_regs::ch_reg(ch, dma_regs::ChDoneHead), v, err);
      dma_rpt.check(!err && (v == 32'h0), $sformatf("channel %0d: CH_DONE_HEAD %h after the reset",
                                                    ch, v));
    end
    env.host.write32(cfg.slv_reg(dl_pkg::PageClusterCtrl, env.RegFabUpper), 32'h1, resp);
    regs.setup(src);
    env.boot();
    stop_streams = 1'b0;
    fork
      run_streams();
      env.wait_cores();
    join
    dma_check_end();
    dma_rpt.check(status_count[dma_regs::StatusOk] > 0, "no DMA descriptor ended OK");
  endtask
endclass
