// dma_tb_pkg: the class-based test bench of the DMA engine (dl_dma): configuration, descriptor,
// the DPI wrapper of the C++ model, the scratchpad port model, the register driver and the
// register map of the DMA page, environment and tests. One class per file.
package dma_tb_pkg;

  localparam int unsigned MaxSpmPorts = 4;  // the width of dma_spm_if's port vectors

  `include "dma_model_dpi.svh"

  // The channels' AXI interfaces, registered by the test bench top.
  class dma_vifs;
    static virtual dl_axi_if axi[4];
  endclass

  `include "dma_cfg.svh"
  `include "dma_desc.svh"
  `include "dma_ref_model.svh"
  `include "dma_axi_rules.svh"
  `include "dma_spm_port_model.svh"
  `include "dma_reg_access.svh"
  `include "dma_reg_driver.svh"
  `include "dma_regs.svh"
  `include "dma_env.svh"
  `include "dma_test.svh"
  `include "dma_test_random.svh"
  `include "dma_test_faults.svh"
  `include "dma_test_perf.svh"
  `include "dma_test_regs.svh"
  `include "dma_test_urgent.svh"
  `include "dma_test_stream.svh"
  `include "dma_test_stream_perf.svh"
  `include "dma_test_overlap_err.svh"

  // Runs the test named by +test and ends the simulation with PASS or FAIL.
  task automatic dma_run(dma_env env);
    dma_test t;
    case (env.cfg.test)
      "random", "small", "twod", "bp", "tails": begin
        dma_test_random r;
        r = new(env.cfg.test);
        t = r;
      end
      "errors", "abort", "reset", "chaos": begin
        dma_test_faults f;
        f = new(env.cfg.test);
        t = f;
      end
      "perf": begin
        dma_test_perf p;
        p = new(env.cfg.test);
        t = p;
      end
      "regs": begin
        dma_test_regs g;
        g = new(env.cfg.test);
        t = g;
      end
      "urgent": begin
        dma_test_urgent u;
        u = new(env.cfg.test);
        t = u;
      end
      "stream", "stream_abort": begin
        dma_test_stream s;
        s = new(env.cfg.test);
        t = s;
      end
      "stream_perf": begin
        dma_test_stream_perf s;
        s = new(env.cfg.test);
        t = s;
      end
      "overlap_err": begin
        dma_test_overlap_err o;
        o = new(env.cfg.test);
        t = o;
      end
      default: begin
        $display("FAIL: unknown test %s", env.cfg.test);
        $fatal(1);
      end
    endcase
    $display("%s", env.cfg.sprint());
    env.start();
    env.reset_dut(8);
    t.body(env);
    env.finish();
    t.check(env);
    dl_common_tb_pkg::dl_tb_report::finish_all();
  endtask

  // The test's knobs before the environment is built.
  function automatic void dma_configure(dma_cfg cfg);
    dma_test t;
    case (cfg.test)
      "random", "small", "twod", "bp", "tails": begin
        dma_test_random r;
        r = new(cfg.test);
        t = r;
      end
      "errors", "abort", "reset", "chaos": begin
        dma_test_faults f;
        f = new(cfg.test);
        t = f;
      end
      "perf": begin
        dma_test_perf p;
        p = new(cfg.test);
        t = p;
      end
      "urgent": begin
        dma_test_urgent u;
        u = new(cfg.test);
        t = u;
      end
      "stream", "stream_abort": begin
        dma_test_stream s;
        s = new(cfg.test);
        t = s;
      end
      "stream_perf": begin
        dma_test_stream_perf s;
        s = new(cfg.test);
        t = s;
      end
      "overlap_err": begin
        dma_test_overlap_err o;
        o = new(cfg.test);
        t = o;
      end
      default: t = new(cfg.test);
    endcase
    t.configure(cfg);
  endfunction

endpackage
