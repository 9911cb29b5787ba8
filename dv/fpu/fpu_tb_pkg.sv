// fpu_tb_pkg: the class-based unit test bench of the floating-point unit (dl_fpu): the
// reference over DPI, stimulus, sequences, driver, result-ready driver, monitor, scoreboard,
// coverage, environment and tests. One class per file.
package fpu_tb_pkg;
  import dl_fpu_pkg::*;
  import dl_common_tb_pkg::dl_tb_report;

  // A check whose message is formatted only when it fails (the scoreboard checks every cycle).
  `define FPU_CHECK(RPT, COND, MSG) \
    begin \
      if (COND) RPT.check(1'b1, ""); \
      else RPT.check(1'b0, MSG); \
    end

  `include "fpu_ref_dpi.svh"
  `include "fpu_snapshot.svh"
  `include "fpu_cfg.svh"
  `include "fpu_stim.svh"
  `include "fpu_sequence.svh"
  `include "fpu_seq_directed.svh"
  `include "fpu_seq_random.svh"
  `include "fpu_coverage.svh"
  `include "fpu_driver.svh"
  `include "fpu_rsp_driver.svh"
  `include "fpu_monitor.svh"
  `include "fpu_scoreboard.svh"
  `include "fpu_env.svh"
  `include "fpu_test.svh"
  `include "fpu_test_directed.svh"
  `include "fpu_test_random.svh"
  `include "fpu_test_flush.svh"
  `include "fpu_test_divsqrt.svh"

  // Runs the test named by +test and ends the simulation with PASS or FAIL.
  task automatic fpu_run(virtual fpu_if vif);
    fpu_cfg      cfg = new();
    fpu_test     t;
    fpu_stim     stim = new();
    fpu_sequence seq;
    fpu_env      env;
    void'($value$plusargs("test=%s", cfg.test));
    case (cfg.test)
      "directed": begin
        fpu_test_directed d = new(cfg.test);
        t = d;
      end
      "random": begin
        fpu_test_random r = new(cfg.test);
        t = r;
      end
      "flush": begin
        fpu_test_flush f = new(cfg.test);
        t = f;
      end
      "divsqrt": begin
        fpu_test_divsqrt d = new(cfg.test);
        t = d;
      end
      default: begin
        $display("FAIL: unknown test %s", cfg.test);
        $fatal(1);
      end
    endcase
    t.configure(cfg);
    cfg.read_plusargs();
    $display("%s", cfg.sprint());
    process::self().srandom(cfg.seed);
    seq = t.make_sequence(cfg, stim);
    env = new(vif, cfg, seq);
    env.run(64'd100 * (seq.remaining() + 1000));
    env.summary();
    t.check(env);
    dl_tb_report::finish_all();
  endtask
endpackage
