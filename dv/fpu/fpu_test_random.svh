// fpu_test_random: random operations on fixed seeds (fpu_seq_random) with request gaps and
// random backpressure on rsp_ready_i; every result checked against the reference.
class fpu_test_random extends fpu_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(fpu_cfg cfg);
    cfg.ops = 400000;
    cfg.gap_pct = 10;
    cfg.bp_pct = 20;
    cfg.flush_permille = 0;
    cfg.iter_pct = 2;
  endfunction
endclass
