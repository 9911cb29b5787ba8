// fpu_test_flush: random operations with flush_i at random points (about one cycle in 40),
// with gaps, backpressure and a divide or square root share of 15 %: a flushed operation's
// result must never appear, and the operations accepted after the flush must all complete;
// reset pulses under traffic every 5,000 cycles.
class fpu_test_flush extends fpu_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(fpu_cfg cfg);
    cfg.ops = 60000;
    cfg.gap_pct = 20;
    cfg.bp_pct = 25;
    cfg.flush_permille = 25;
    cfg.iter_pct = 15;
    cfg.reset_every = 5000;
  endfunction

  virtual function void check(fpu_env env);
    super.check(env);
    env.rpt.check(env.sb.flushed_ops > 1000, $sformatf("only %0d operations flushed",
                                                       env.sb.flushed_ops));
    env.rpt.check(env.resets > 5, "too few resets under traffic");
  endfunction
endclass
