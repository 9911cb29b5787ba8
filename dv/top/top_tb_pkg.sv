// top_tb_pkg: the classes of the top-level test bench, one per file: virtual interfaces,
// configuration, host access, commit monitor, expected memory, environment, host traffic and
// the tests. The commit record and the Spike comparison are the core environment's
// (dv/core/tb/dl_core_commit_rec.svh, dl_core_scoreboard.svh), included here unchanged.
package top_tb_pkg;

  `include "dl_core_commit_rec.svh"
  `include "dl_core_scoreboard.svh"
  `include "top_vifs.svh"
  `include "top_cfg.svh"
  `include "top_host.svh"
  `include "top_core_monitor.svh"
  `include "top_mem_ref.svh"
  `include "top_scoreboard.svh"
  `include "top_irq_agent.svh"
  `include "top_unit_monitor.svh"
  `include "top_coverage.svh"
  `include "top_env.svh"
  `include "top_host_traffic.svh"
  `include "top_test_base.svh"
  `include "top_test_smoke.svh"
  `include "top_test_host.svh"
  `include "top_test_reset.svh"
  `include "top_test_regs.svh"
  `include "top_test_faults.svh"
  `include "top_test_fencei.svh"
  `include "top_group_base.svh"
  `include "top_test_matmul.svh"
  `include "top_test_group.svh"
  `include "top_test_upset_triple.svh"
  `include "top_test_upset_pair.svh"
  `include "top_test_hmr_modes.svh"
  `include "top_test_shared_miss.svh"
  `include "top_test_periph.svh"
  `include "top_unit_base.svh"
  `include "top_test_event.svh"
  `include "top_wq_agent.svh"
  `include "top_test_wq.svh"
  `include "top_test_wq_group.svh"
  `include "top_test_event_group.svh"
  // DMA tests: the unit bench's register map and DMA model (dv/dma), then the tests
  `include "dma_model_dpi.svh"
  `include "dma_desc.svh"
  `include "dma_ref_model.svh"
  `include "dma_reg_access.svh"
  `include "dma_regs.svh"
  `include "top_test_dma_base.svh"
  `include "top_test_dma.svh"
  `include "top_test_dma_perf.svh"
  `include "top_test_dma_event.svh"
  `include "top_test_dma_reset.svh"

  // Runs the test named by +test and ends the simulation with PASS or FAIL.
  task automatic top_run(dl_pkg::dl_cfg_t cfg);
    top_cfg       tc;
    top_test_base test;
    tc = new(cfg);
    process::self().srandom(tc.seed);
    $display("top test %s, %0d cores, seed %0d", tc.test, tc.num_cores, tc.seed);
    case (tc.test)
      "smoke": begin
        top_test_smoke t;
        t = new(tc);
        test = t;
      end
      "host": begin
        top_test_host t;
        t = new(tc);
        test = t;
      end
      "reset": begin
        top_test_reset t;
        t = new(tc);
        test = t;
      end
      "regs": begin
        top_test_regs t;
        t = new(tc);
        test = t;
      end
      "matmul": begin
        top_test_matmul t;
        t = new(tc);
        test = t;
      end
      "faults": begin
        top_test_faults t;
        t = new(tc);
        test = t;
      end
      "fencei": begin
        top_test_fencei t;
        t = new(tc);
        test = t;
      end
      "group_pairs": begin
        top_test_group t;
        t = new(tc, 1'b0);
        test = t;
      end
      "group_triples": begin
        top_test_group t;
        t = new(tc, 1'b1);
        test = t;
      end
      "upset_triple": begin
        top_test_upset_triple t;
        t = new(tc);
        test = t;
      end
      "upset_pair": begin
        top_test_upset_pair t;
        t = new(tc);
        test = t;
      end
      "hmr_modes": begin
        top_test_hmr_modes t;
        t = new(tc);
        test = t;
      end
      "shared_miss": begin
        top_test_shared_miss t;
        t = new(tc);
        test = t;
      end
      "periph": begin
        top_test_periph t;
        t = new(tc);
        test = t;
      end
      "event": begin
        top_test_event t;
        t = new(tc);
        test = t;
      end
      "event_group": begin
        top_test_event_group t;
        t = new(tc);
        test = t;
      end
      "wq_group": begin
        top_test_wq_group t;
        t = new(tc);
        test = t;
      end
      "wq": begin
        top_test_wq t;
        t = new(tc);
        test = t;
      end
      "dma": begin
        top_test_dma t;
        t = new(tc);
        test = t;
      end
      "dma_abort": begin
        top_test_dma t;
        t = new(tc, 25);
        test = t;
      end
      "dma_reset": begin
        top_test_dma_reset t;
        t = new(tc);
        test = t;
      end
      "dma_perf": begin
        top_test_dma_perf t;
        t = new(tc);
        test = t;
      end
      "dma_perf_unaligned": begin
        top_test_dma_perf t;
        t = new(tc, 3);
        test = t;
      end
      "dma_event": begin
        top_test_dma_event t;
        t = new(tc);
        test = t;
      end
      default: begin
        $display("FAIL: unknown test %s", tc.test);
        $fatal(1);
      end
    endcase
    test.run();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  endtask

endpackage
