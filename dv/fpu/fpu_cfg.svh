// fpu_cfg: the knobs of one FPU bench run. The test sets its defaults in configure(); the
// plusargs +seed, +ops, +gap_pct, +bp_pct, +flush_permille and +reset_every override them.
class fpu_cfg;
  string       test = "directed";
  int unsigned seed = 1;
  int unsigned ops = 1000;           // operations of the random sequences
  int unsigned gap_pct = 0;          // chance of an idle request cycle, percent
  int unsigned bp_pct = 0;           // chance that a backpressure run starts, percent
  int unsigned flush_permille = 0;   // chance of flush_i in a cycle, per mille
  int unsigned reset_every = 0;      // cycles between reset pulses under traffic (0: none)
  int unsigned iter_pct = 3;         // share of divide and square root in random sequences
  int unsigned fused_c_count = 4;    // addends crossed with each (a, b) pair in directed
  bit          full_rate = 0;        // measure throughput and latency (no gaps, no backpressure)

  function void read_plusargs();
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("bp_pct=%d", bp_pct));
    void'($value$plusargs("flush_permille=%d", flush_permille));
    void'($value$plusargs("reset_every=%d", reset_every));
    void'($value$plusargs("iter_pct=%d", iter_pct));
  endfunction

  function string sprint();
    return $sformatf({"fpu test %s: seed %0d, ops %0d, gaps %0d %%, backpressure %0d %%, ",
                      "flush %0d per mille, reset every %0d cycles, divide/sqrt %0d %%"}, test,
                     seed, ops, gap_pct, bp_pct, flush_permille, reset_every, iter_pct);
  endfunction
endclass
