// top_test_dma: DMA traffic beside the cores and the host. The DMA starts first and the cores
// boot while its descriptors are in flight; the cores run their programs (the default set),
// the host runs its random scratchpad traffic in its own region, and meanwhile
// the host keeps every DMA channel busy with random descriptors in all four directions (1D
// and 2D, any alignment, from one byte, 4 KiB crossings on the fabric), a few of them with a
// fabric SLVERR or DECERR (READ_ERROR or WRITE_ERROR, the channel restarted); with an abort
// rate (test dma_abort) the host aborts a channel at a random point after a push. At the end
// the host interrupt path: IRQ_DONE_EN of channel 0 with HostIrqDma enabled in cluster
// control raises irq_host_o while an entry waits, sticky in IRQ_STATUS until cleared. Every
// entry, event and destination byte is checked against the DMA model, every host burst
// against the cluster model, every core against Spike.
class top_test_dma extends top_test_dma_base;
  top_host_traffic traffic;
  int unsigned     per_channel;
  int unsigned     abort_pct;  // per push: abort the channel right after it
  int unsigned     aborts;
  bit              stop_streams;  // the streams end after their current step, without draining

  function new(top_cfg cfg, int unsigned abort_pct = 0);
    super.new(cfg);
    traffic         = new(cfg, env.host);
    per_channel     = 24;
    this.abort_pct  = abort_pct;
    void'($value$plusargs("dma_descs=%d", per_channel));
  endfunction

  // CH_CMD.ABORT through the host; the model learns it first (an ABORTED entry taken right
  // after the write is then allowed).
  task abort(int unsigned ch);
    lock.get();
    model.abort(ch);
    regs.cmd(src, ch, dma_regs::CmdAbort);
    aborts++;
    lock.put();
  endtask

  task channel_stream(int unsigned ch);
    int unsigned issued;
    issued = 0;
    while (issued < per_channel) begin
      dma_desc d;
      bit      ok;
      bit      took;
      if (stop_streams) return;
      if (inflight[ch].size() < 5) begin
        d = gen_desc(ch, (cfg.region_bytes >= 4096) ? 3000 : 200);
        if (d != null) begin
          if ($urandom_range(9) == 0) inject(d);
          push(d, ok);
          if (ok) issued++;
          else free_slot(d);
          if (ok && ($urandom_range(99) < abort_pct)) begin
            repeat ($urandom_range(60)) @(posedge env.ctrl.clk_core_i);
            abort(ch);
          end
        end
      end
      poll(ch, took);
      if (!took) repeat ($urandom_range(40, 5)) @(posedge env.ctrl.clk_core_i);
    end
    drain(ch, 200000);
  endtask

  // IRQ_DONE_EN on channel 0 and HostIrqDma in IRQ_ENABLE: the host interrupt rises with the
  // entry, IRQ_STATUS keeps it after the entry is taken, until its RW1C clear.
  task irq_path();
    logic [1:0]  resp;
    logic [31:0] v;
    dma_desc     d;
    bit          ok;
    regs.irq_done_en[0] = 1'b1;
    regs.setup(src);
    env.irq_allowed = 1'b1;
    env.host.write32(cfg.slv_reg(dl_pkg::PageClusterCtrl, RegIrqEnable),
                     32'(1) << dl_pkg::HostIrqDma, resp);
    d = null;
    while (d == null) d = gen_desc(0, 64);
    push(d, ok);
    dma_rpt.check(ok, "interrupt descriptor not pushed");
    begin
      int unsigned waited;
      waited = 0;
      while ((env.ctrl.irq_host !== 1'b1) && (waited < 20000)) begin
        @(posedge env.ctrl.clk_core_i);
        waited++;
      end
      dma_rpt.check(env.ctrl.irq_host === 1'b1,
                    "irq_host_o did not rise with IRQ_DONE_EN and a completion entry");
    end
    drain(0, 20000);
    env.host.read32(cfg.slv_reg(dl_pkg::PageClusterCtrl, RegIrqStatus), v, resp);
    dma_rpt.check(v[dl_pkg::HostIrqDma], $sformatf("IRQ_STATUS %h without the DMA bit", v));
    env.host.write32(cfg.slv_reg(dl_pkg::PageClusterCtrl, RegIrqStatus),
                     32'(1) << dl_pkg::HostIrqDma, resp);
    repeat (20) @(posedge env.ctrl.clk_core_i);
    dma_rpt.check(env.ctrl.irq_host === 1'b0, "irq_host_o high after the DMA entry was taken");
    env.host.write32(cfg.slv_reg(dl_pkg::PageClusterCtrl, RegIrqEnable), 32'h0, resp);
    regs.irq_done_en[0] = 1'b0;
    regs.setup(src);
  endtask

  // The host's scratchpad traffic, one burst at a time between the DMA register accesses, so
  // that its reads overlap no host write and the scoreboard compares them.
  task host_traffic(int unsigned ops);
    for (int unsigned k = 0; k < ops; k++) begin
      lock.get();
      traffic.run(1);
      lock.put();
      repeat ($urandom_range(30, 1)) @(posedge env.ctrl.clk_core_i);
    end
  endtask

  virtual task body();
    // the DMA starts first; the cores boot while its descriptors are in flight
    dma_setup();
    fork
      begin
        repeat (400) @(posedge env.ctrl.clk_core_i);
        lock.get();
        env.boot();
        lock.put();
        env.wait_cores();
      end
      host_traffic(200);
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
    irq_path();
    dma_check_end();
    dma_rpt.check(status_count[dma_regs::StatusOk] > 0, "no DMA descriptor ended OK");
    if (abort_pct > 0) begin
      dma_rpt.check(aborts > 0 && status_count[dma_regs::StatusAborted] > 0,
                    $sformatf("%0d aborts, %0d ABORTED entries", aborts,
                              status_count[dma_regs::StatusAborted]));
    end
    if (errs_injected > 0) begin
      dma_rpt.check(status_count[dma_regs::StatusReadError] +
                    status_count[dma_regs::StatusWriteError] > 0, "no DMA error entry");
    end
    $display("host traffic: %0d writes, %0d reads, %0d bytes checked", traffic.writes,
             traffic.reads, traffic.bytes_checked);
  endtask
endclass
