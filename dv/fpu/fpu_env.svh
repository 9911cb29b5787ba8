// fpu_env: the FPU bench's environment: request driver, result-ready driver, monitor,
// scoreboard and coverage on one interface, run cycle by cycle in one process (drive after the
// falling edge, sample 0.2 ns later, step the scoreboard), from random initial state (the
// model's own random reset values) through a reset of a few cycles, with reset pulses under
// traffic every reset_every cycles, until the sequence is done and nothing is in flight.
class fpu_env;
  virtual fpu_if vif;
  fpu_cfg        cfg;
  dl_tb_report   rpt;
  fpu_coverage   cov;
  fpu_driver     drv;
  fpu_rsp_driver rsp_drv;
  fpu_monitor    mon;
  fpu_scoreboard sb;
  longint        cycle = 0;
  int unsigned   resets = 0;
  longint        trace_from = -1;  // +trace_from, +trace_to: print the ports of those cycles
  longint        trace_to = -1;

  function new(virtual fpu_if vif, fpu_cfg cfg, fpu_sequence seq);
    this.vif = vif;
    this.cfg = cfg;
    rpt = new("fpu");
    cov = new();
    drv = new(vif, cfg, seq);
    rsp_drv = new(vif, cfg);
    mon = new(vif);
    sb = new(rpt, cov);
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  endfunction

  function void trace(fpu_snapshot_t s);
    if (cycle < trace_from || cycle > trace_to) return;
    $display($sformatf({"cycle %0d: rst_n %b req_valid %b op %s tag %02h ready %b | ",
                        "rsp_valid %b tag %02h value %08h flags %05b rsp_ready %b | ",
                        "flush %b busy %b | model in flight %0d"},
             cycle, s.rst_n, s.req_valid, s.req.op.name(), s.req.tag, s.req_ready, s.rsp_valid,
             s.rsp.tag, s.rsp.value, s.rsp.flags, s.rsp_ready, s.flush, s.busy, sb.in_flight()));
  endfunction

  // Reset for `cycles` cycles, asserted after a falling edge (asynchronously to the clock).
  task reset(int unsigned cycles);
    @(negedge vif.clk_i);
    #0.4;
    vif.rst_n = 1'b0;
    drv.reset();
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge vif.clk_i);
      cycle++;
      vif.req_valid = $urandom_range(0, 1);
      vif.req = fpu_sequence::blank(FpuAdd, 0);
      vif.rsp_ready = $urandom_range(0, 1);
      #0.2;
      sb.step(mon.sample(), cycle);
    end
    @(negedge vif.clk_i);
    vif.rst_n = 1'b1;
    vif.req_valid = 1'b0;
  endtask

  task run(longint max_cycles);
    int unsigned idle = 0;
    vif.rst_n = 1'b0;  // from time 0: the unit's state is random until the reset
    vif.req_valid = 1'b0;
    vif.flush = 1'b0;
    vif.rsp_ready = 1'b0;
    #0.3;
    reset(4);
    forever begin
      fpu_snapshot_t s;
      if ((cfg.reset_every != 0) && (cycle % cfg.reset_every == cfg.reset_every / 2)) begin
        reset($urandom_range(1, 3));
        resets++;
      end
      @(negedge vif.clk_i);
      cycle++;
      drv.drive();
      rsp_drv.drive();
      #0.2;
      s = mon.sample();
      trace(s);
      sb.step(s, cycle);
      drv.update((s.req_valid === 1'b1) && (s.req_ready === 1'b1) && (s.flush !== 1'b1),
                 s.flush === 1'b1);
      if (drv.done() && (sb.in_flight() == 0)) begin
        if (++idle > 4) break;
      end else begin
        idle = 0;
      end
      if (cycle > max_cycles) begin
        rpt.error($sformatf("not done after %0d cycles (%0d in flight)", cycle,
                            sb.in_flight()));
        break;
      end
    end
    sb.finish(mon.sample());
    // The last cycles: nothing offered, busy low.
    rpt.check(vif.rsp_valid === 1'b0 && vif.busy === 1'b0, "idle unit offers a result or is busy");
  endtask

  function void summary();
    $display($sformatf({"fpu env: %0d cycles, %0d requests offered, %0d dropped by flush ",
                        "or reset, %0d flush cycles, %0d backpressure cycles, %0d resets"},
             cycle, drv.offered, drv.dropped, drv.flushes, rsp_drv.stall_cycles, resets));
    sb.summary();
    rpt.summary();
  endfunction
endclass
