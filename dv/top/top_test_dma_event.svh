// top_test_dma_event: a DMA completion event wakes a core. Core 0 runs top_dma_event.S: it
// pushes a descriptor through its own staging registers (core slot 0's, beside the host's),
// enables channel 0's event line in its event mask and sleeps on its blocking EV_WAIT until the
// completion event arrives through the event unit, then checks and pops the completion entry;
// the other cores run top_prog.S. The routine is left out of the Spike comparison (Spike has
// neither device; its reference build puts the expected values into the same registers). The
// test bench gives the DMA model the same descriptor, checks one completion event on channel 0
// and the destination bytes (read back through the host) against the model, and that core 0's
// clock was gated for at least 20 cycles before its exit (the parked wait: the program does
// not sleep otherwise).
class top_test_dma_event extends top_test_dma_base;
  dma_desc d;

  function new(top_cfg cfg);
    super.new(cfg);
    env.skip_range(0, env.prog_symbol(0, "tb_dma_wait"), env.prog_symbol(0, "tb_dma_wait_end"));
    // the descriptor of top_dma_event.S
    d            = new();
    d.ch         = 0;
    d.src        = FabSrc + 32'h100;
    d.dst        = spm_dst;
    d.len        = (cfg.region_bytes >= 4096) ? 4096 : 256;
    d.rows       = 1;
    d.src_stride = 0;
    d.dst_stride = 0;
  endfunction

  // Core 0's core cycles without a clock pulse until its exit (sampled just after each rising
  // clk_core edge, where a running gated clock is high): its clock is gated while its wait is
  // parked.
  task count_gated(output longint gated);
    gated = 0;
    while (!env.mon[0].done) begin
      @(posedge env.ctrl.clk_core_i);
      #0.3;
      if (top_vifs::trace[0].clk_i !== 1'b1) gated++;
    end
  endtask

  virtual task body();
    string  msg;
    longint gated;
    dma_setup();
    d.number = model.push(0, d);
    env.boot();
    count_gated(gated);
    $display("core0: %0d core cycles with its clock gated before its exit", gated);
    // the wait parks for the transfer's duration (a memory round trip at least)
    dma_rpt.check(gated >= 20, $sformatf("core0's clock was gated for only %0d cycles", gated));
    env.wait_cores();
    // core 0 checked the entry (status OK, the tag) before its workload and exit
    if (env.mon[0].exit_value == 32'h1) begin
      msg = model.complete(0, dma_regs::StatusOk, 1'b0);
      dma_rpt.check(msg == "", msg);
      entries[0]++;
      status_count[dma_regs::StatusOk]++;
    end else begin
      dma_rpt.error($sformatf("core0 ended with code %0d before its DMA entry was checked",
                              env.mon[0].exit_value >> 1));
    end
    pushed++;
    dma_check_end();
  endtask
endclass
