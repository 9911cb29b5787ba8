// ic_test: base of the instruction-cache tests. configure() sets the knobs before the build,
// run() is the stimulus after reset, check() the test's own end-of-test expectations.
virtual class ic_test;
  pure virtual function void configure(ic_env env);
  pure virtual task run(ic_env env);
  pure virtual function void check(ic_env env);

  // Fetches a list of addresses on one slot and waits until everything is answered.
  static task fetch_and_wait(ic_env env, int unsigned slot, logic [31:0] addrs[$]);
    foreach (addrs[i]) begin
      env.fetch[slot].script.push_back(addrs[i]);
    end
    wait_quiet(env);
  endtask

  static task wait_quiet(ic_env env, int unsigned limit = 4000);
    int unsigned waited;
    waited = 0;
    env.wait_cycles(2);
    while (!env.quiet() && (waited < limit)) begin
      env.wait_cycles(1);
      waited++;
    end
    env.rpt.check(env.quiet(), $sformatf("not quiet after %0d cycles", limit));
  endtask

  // Cluster invalidate, then quiet.
  static task invalidate(ic_env env);
    env.inval_now = 1'b1;
    wait_quiet(env);
  endtask

  // The beat of the line that holds the block at addr.
  static function int unsigned beat_of(ic_env env, logic [31:0] addr);
    return int'(addr[4:3]) / (4 / env.cfg.line_beats);
  endfunction

  // Settings of a directed test: no random stream or event.
  static function void directed(ic_env env);
    env.cfg.valid_pct      = 0;
    env.cfg.kill_ppm       = 0;
    env.cfg.jump_ppm       = 0;
    env.cfg.flush_ppm      = 0;
    env.cfg.inval_ppm      = 0;
    env.cfg.change_ppm     = 0;
    env.cfg.shot_err_ppm   = 0;
    env.cfg.reset_ppm      = 0;
    env.cfg.perm_err_lines = 0;
  endfunction
endclass
