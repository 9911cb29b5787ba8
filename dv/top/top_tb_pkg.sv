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
  `include "top_recovery_model.svh"
  `include "top_recovery_track.svh"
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
  `include "dl_debug_model.svh"
  `include "top_debug_view.svh"
  `include "top_debugger.svh"
  `include "top_debug_base.svh"
  `include "top_test_debug_halt.svh"
  `include "top_test_debug_regs.svh"
  `include "top_test_debug_step.svh"
  `include "top_test_debug_trigger.svh"
  `include "top_test_debug_mem.svh"
  `include "top_test_debug_group.svh"
  `include "top_test_debug_reset.svh"
  `include "top_test_debug_inactive.svh"
  `include "top_test_debug_busy.svh"
  `include "top_test_debug_run.svh"
  `include "top_test_debug_contend.svh"
  `include "top_test_debug_held.svh"
  `include "top_test_debug_map.svh"
  `include "top_test_debug_ebreak.svh"
  `include "top_test_debug_watch.svh"
  `include "top_test_debug_steptrap.svh"
  `include "top_test_recovery.svh"
  `include "top_test_rec_fetch_diverge.svh"
  `include "top_test_rec_wq_pop.svh"
  `include "top_test_rec_replay.svh"
  `include "top_test_rec_resync.svh"
  `include "top_test_rec_backup_words.svh"
  `include "top_test_rec_held_split.svh"
  `include "top_test_rec_wfi_replay.svh"
  `include "top_test_rec_sw_restart.svh"
  `include "top_test_split_lock.svh"
  `include "top_test_rec_software.svh"
  `include "top_test_rec_defer_exit.svh"
  // exceptions and slave-port error responses for the functional coverage (tests_cov.mk)
  `include "top_test_traps.svh"
  `include "top_test_host_holes.svh"
  `include "top_test_debug_cov.svh"
  // lockstep tests (dv/top/tests_lockstep.mk)
  `include "top_test_upset_two.svh"
  `include "top_test_ls_sleep.svh"
  `include "top_test_sl_unit.svh"
  `include "top_test_exit_sweep.svh"
  `include "top_test_abort_sweep.svh"
  // the cores' own register accesses and interrupt sources (dv/top/tests_periph.mk)
  `include "top_test_irq_spike.svh"
  `include "top_test_periph_write.svh"
  `include "top_test_wq_pop.svh"
  `include "top_test_irq_bits.svh"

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
      "debug_halt": begin
        top_test_debug_halt t;
        t = new(tc);
        test = t;
      end
      "debug_regs": begin
        top_test_debug_regs t;
        t = new(tc);
        test = t;
      end
      "debug_step": begin
        top_test_debug_step t;
        t = new(tc);
        test = t;
      end
      "debug_trigger": begin
        top_test_debug_trigger t;
        t = new(tc);
        test = t;
      end
      "debug_mem": begin
        top_test_debug_mem t;
        t = new(tc);
        test = t;
      end
      "debug_group": begin
        top_test_debug_group t;
        t = new(tc);
        test = t;
      end
      "debug_reset": begin
        top_test_debug_reset t;
        t = new(tc);
        test = t;
      end
      "debug_inactive": begin
        top_test_debug_inactive t;
        t = new(tc);
        test = t;
      end
      "debug_busy": begin
        top_test_debug_busy t;
        t = new(tc);
        test = t;
      end
      "debug_run": begin
        top_test_debug_run t;
        t = new(tc);
        test = t;
      end
      "debug_contend": begin
        top_test_debug_contend t;
        t = new(tc);
        test = t;
      end
      "debug_held": begin
        top_test_debug_held t;
        t = new(tc);
        test = t;
      end
      "debug_map": begin
        top_test_debug_map t;
        t = new(tc);
        test = t;
      end
      "debug_ebreak": begin
        top_test_debug_ebreak t;
        t = new(tc);
        test = t;
      end
      "debug_watch": begin
        top_test_debug_watch t;
        t = new(tc);
        test = t;
      end
      "debug_steptrap": begin
        top_test_debug_steptrap t;
        t = new(tc);
        test = t;
      end
      "recovery": begin
        top_test_recovery t;
        t = new(tc);
        test = t;
      end
      "split_lock": begin
        top_test_split_lock t;
        t = new(tc);
        test = t;
      end
      "rec_wq_pop": begin
        top_test_rec_wq_pop t;
        t = new(tc);
        test = t;
      end
      "rec_fetch_diverge": begin
        top_test_rec_fetch_diverge t;
        t = new(tc);
        test = t;
      end
      "rec_software": begin
        top_test_rec_software t;
        t = new(tc);
        test = t;
      end
      "rec_replay": begin
        top_test_rec_replay t;
        t = new(tc);
        test = t;
      end
      "rec_resync": begin
        top_test_rec_resync t;
        t = new(tc);
        test = t;
      end
      "rec_backup_words": begin
        top_test_rec_backup_words t;
        t = new(tc);
        test = t;
      end
      "rec_held_split": begin
        top_test_rec_held_split t;
        t = new(tc);
        test = t;
      end
      "rec_wfi_replay": begin
        top_test_rec_wfi_replay t;
        t = new(tc);
        test = t;
      end
      "rec_sw_restart": begin
        top_test_rec_sw_restart t;
        t = new(tc);
        test = t;
      end
      "rec_defer_exit": begin
        top_test_rec_defer_exit t;
        t = new(tc);
        test = t;
      end
      "traps": begin
        top_test_traps t;
        t = new(tc);
        test = t;
      end
      "host_holes": begin
        top_test_host_holes t;
        t = new(tc);
        test = t;
      end
      "debug_cov": begin
        top_test_debug_cov t;
        t = new(tc);
        test = t;
      end
      // lockstep tests (dv/top/tests_lockstep.mk)
      "upset_two": begin
        top_test_upset_two t;
        t = new(tc);
        test = t;
      end
      "ls_sleep": begin
        top_test_ls_sleep t;
        t = new(tc);
        test = t;
      end
      "sl_unit": begin
        top_test_sl_unit t;
        t = new(tc);
        test = t;
      end
      "exit_sweep": begin
        top_test_exit_sweep t;
        t = new(tc);
        test = t;
      end
      "abort_sweep": begin
        top_test_abort_sweep t;
        t = new(tc);
        test = t;
      end
      // the cores' own register accesses and interrupt sources (dv/top/tests_periph.mk)
      "irq_spike": begin
        top_test_irq_spike t;
        t = new(tc);
        test = t;
      end
      "periph_write", "driver": begin
        top_test_periph_write t;
        t = new(tc);
        test = t;
      end
      "wq_pop": begin
        top_test_wq_pop t;
        t = new(tc);
        test = t;
      end
      "irq_bits": begin
        top_test_irq_bits t;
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
