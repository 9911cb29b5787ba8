// fpu_test_divsqrt: divide and square root, half of the operations, mixed with pipelined ones
// (which overtake them), with subnormal, tiny-quotient and special operands, gaps and
// backpressure: results, the 20-cycle bound, req_ready_o's rules for the iterative unit and
// the result port's priority.
class fpu_test_divsqrt extends fpu_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(fpu_cfg cfg);
    cfg.ops = 40000;
    cfg.gap_pct = 5;
    cfg.bp_pct = 10;
    cfg.iter_pct = 50;
  endfunction

  virtual function void check(fpu_env env);
    super.check(env);
    env.rpt.check(env.sb.accepted_iter > 10000, "too few divide/sqrt operations");
    env.rpt.check(env.sb.priority_holds >= 50,
                  "too few divide/sqrt results meeting a pipelined one at the result port");
  endfunction
endclass
