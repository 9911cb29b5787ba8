// fpu_test: an FPU unit test. configure() sets the knobs (plusargs then override them),
// make_sequence() builds the stimulus, check() adds the test's own end-of-run expectations.
class fpu_test;
  string name;

  function new(string name);
    this.name = name;
  endfunction

  virtual function void configure(fpu_cfg cfg);
  endfunction

  virtual function fpu_sequence make_sequence(fpu_cfg cfg, fpu_stim stim);
    fpu_seq_random s = new(stim, cfg.ops, cfg.iter_pct);
    return s;
  endfunction

  virtual function void check(fpu_env env);
    env.rpt.check(env.sb.results > 0, "no result checked");
    env.rpt.check(env.sb.value_errors == 0, $sformatf("%0d results differ from the reference",
                                                      env.sb.value_errors));
  endfunction
endclass
