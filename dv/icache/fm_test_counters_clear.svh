// fm_test_counters_clear: clears of the per-class counters written while the burst sources
// request and are granted (fabric-master document, Registers: a clear written in cycle c drops
// the registered events, so the counters hold the events of cycles c + 1 and later). Each round
// writes the clear at a random point of write traffic, then stops the sources and compares
// CLS_GRANTS, CLS_STALLS and CLS_MAXWAIT of every class with the counts of the sources since
// the cycle the clear was accepted (the model drops its counts there). Rounds repeat until
// ClearsWithAw of them had an AW request in the clear's cycle (events the clear must drop). The
// grants seen at the master port lag the clock crossing, so they are not compared here
// (fm_test_counters does).
class fm_test_counters_clear extends fm_test;
  localparam int unsigned ClearsWithAw = 4;
  localparam int unsigned MaxRounds = 200;

  int unsigned rounds_checked;
  int unsigned clears_with_aw;

  virtual function void configure(fm_env env);
    env.cfg.errors    = 1'b0;
    env.cfg.burst_pct = 90;
    env.cfg.write_pct = 90;
    env.cfg.ready_pct = 50;
    env.cfg.gap_pct   = 20;
  endfunction

  task compare(fm_env env, int unsigned round);
    for (int unsigned c = 0; c < env.cfg.num_classes; c++) begin
      logic [31:0] v;
      env.reg_read(12'h200 + 12'(16 * c), v);
      env.rpt.check(v == env.burst_grants[c], $sformatf(
                    "round %0d: CLS_GRANTS %0d = %0d, the sources had %0d grants",
                    round,
                    c,
                    v,
                    env.burst_grants[c]
                    ));
      env.reg_read(12'h204 + 12'(16 * c), v);
      env.rpt.check(
        v == env.class_stalls[c], $sformatf(
        "round %0d: CLS_STALLS %0d = %0d, the test counted %0d", round, c, v, env.class_stalls[c]));
      env.reg_read(12'h208 + 12'(16 * c), v);
      env.rpt.check(
        v == 32'(env.class_maxwait[c]), $sformatf(
        "round %0d: CLS_MAXWAIT %0d = %0d, the test measured %0d", round, c, v, env.class_maxwait[c]
        ));
    end
    rounds_checked++;
  endtask

  virtual task run(fm_env env);
    for (int unsigned b = 0; b < env.cfg.num_burst; b++) begin
      env.regs[b].enable = 1'b0;
      env.regs[b].qos_in = 4'(15 - 4 * (b % 4));
      env.program_regulator(b);
    end
    env.set_age_limit(16);
    for (int unsigned r = 0; (r < MaxRounds) && (clears_with_aw < ClearsWithAw); r++) begin
      wait_quiet(env);
      env.sources_enable(1'b1, 1'b0);
      env.wait_cycles($urandom_range(200, 20));
      env.counting = 1'b1;
      env.reg_write(12'h004, 32'd1);
      if (env.clear_with_aw) clears_with_aw++;
      env.wait_cycles(200);
      env.sources_enable(1'b0, 1'b0);
      wait_quiet(env);
      env.counting = 1'b0;
      compare(env, r);
    end
    $display("counters_clear: %0d rounds, %0d clears with an AW request in their cycle",
             rounds_checked, clears_with_aw);
  endtask

  virtual function void check(fm_env env);
    env.rpt.check(clears_with_aw == ClearsWithAw, $sformatf(
                  "%0d of %0d clears had an AW request in their cycle", clears_with_aw, ClearsWithAw
                  ));
  endfunction
endclass
