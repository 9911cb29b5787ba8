// slv_test_perf: throughput of long INCR bursts into the scratchpad: four back-to-back 256-beat
// 64-bit bursts, no gaps and no backpressure on the AXI side, then the same as reads. The rate
// is lane-0 grants (one per 64-bit beat) over the span of those grants in core cycles. With
// +perf_dir=push, four such bursts into the work-queue push page instead, the rate being pushes
// over their span. The requirement-derived floor (+perf_dir=write, read or push) is 0.9 beats
// per core cycle.
class slv_test_perf;
  typedef dl_axi_master_pkg::dl_axi_master_txn txn_t;

  slv_env env;
  slv_cfg tcfg;
  real    floor_rate;

  function new(slv_env env);
    this.env   = env;
    this.tcfg  = env.tcfg;
    floor_rate = 0.9;
  endfunction

  task pass(bit is_write, output real rate, output real axi_rate);
    txn_t   t;
    bit     ok;
    longint t0;
    realtime start;
    realtime stop;
    env.lane.clear_stats();
    for (int unsigned k = 0; k < 4; k++) begin
      t = env.seq.linear(is_write, tcfg.spm_base + k * 2048, 255, k);
      env.agent.send(t);
    end
    start = $realtime;
    env.agent.wait_idle(100000, ok);
    stop = $realtime;
    rate = env.lane.rate(is_write);
    // whole-transfer rate on the AXI side, including the crossings, in beats per core period
    axi_rate = 1024.0 / ((stop - start) / (real'(tcfg.core_ps) / 1000.0));
  endtask

  task push_pass(output real rate, output real axi_rate);
    txn_t    t;
    bit      ok;
    realtime start;
    realtime stop;
    env.pushm.clear_stats();
    for (int unsigned k = 0; k < 4; k++) begin
      t = env.seq.linear(1'b1, 32'h20_0000 | (int'(dl_pkg::PageWqPush) << 12) | (k % 2) * 2048,
                         255, k);
      env.agent.send(t);
    end
    start = $realtime;
    env.agent.wait_idle(100000, ok);
    stop = $realtime;
    rate = env.pushm.rate();
    axi_rate = 1024.0 / ((stop - start) / (real'(tcfg.core_ps) / 1000.0));
  endtask

  task run();
    string dir;
    real   wr_rate;
    real   rd_rate;
    real   wr_axi;
    real   rd_axi;
    dir = "write";
    void'($value$plusargs("perf_dir=%s", dir));
    env.sb.rpt.check((tcfg.gap_pct == 0) && (tcfg.ready_pct == 100) &&
                     (tcfg.use_spm || ((tcfg.gnt_pct == 100) && (tcfg.stall_pct == 0))),
                     "perf: the measurement needs +gap_pct=0 +ready_pct=100 and free lanes");
    env.reset();
    if (dir == "push") begin
      push_pass(wr_rate, wr_axi);
      env.wait_cycles(20);
      env.sb.final_check(env.lane, env.regm, !tcfg.use_spm);
      $display("perf: push  %0.3f beats per core cycle at the push port (%0.3f end to end)",
               wr_rate, wr_axi);
      env.sb.rpt.check(env.pushm.pushes == 1024, $sformatf("%0d pushes, expected 1024",
                                                           env.pushm.pushes));
      env.sb.rpt.check(wr_rate >= floor_rate, $sformatf(
                       "push throughput %0.3f beats per core cycle, below %0.2f", wr_rate,
                       floor_rate));
      env.report();
      return;
    end
    pass(1'b1, wr_rate, wr_axi);
    pass(1'b0, rd_rate, rd_axi);
    env.wait_cycles(20);
    env.sb.final_check(env.lane, env.regm, !tcfg.use_spm);
    $display("perf: write %0.3f beats per core cycle at the lanes (%0.3f end to end)", wr_rate,
             wr_axi);
    $display("perf: read  %0.3f beats per core cycle at the lanes (%0.3f end to end)", rd_rate,
             rd_axi);
    if (dir == "read") begin
      env.sb.rpt.check(rd_rate >= floor_rate, $sformatf(
                       "read throughput %0.3f beats per core cycle, below %0.2f", rd_rate,
                       floor_rate));
    end else begin
      env.sb.rpt.check(wr_rate >= floor_rate, $sformatf(
                       "write throughput %0.3f beats per core cycle, below %0.2f", wr_rate,
                       floor_rate));
    end
    env.report();
  endtask
endclass
