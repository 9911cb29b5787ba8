// ic_tb_pkg: classes of the instruction-cache unit test bench (tb_icache).
package ic_tb_pkg;
  typedef class ic_test_random;
  typedef class ic_test_merge;
  typedef class ic_test_err;
  typedef class ic_test_perf_loop;
  typedef class ic_test_perf_miss;
  typedef class ic_test_alloc_order;
  typedef class ic_test_hit_refill;
  typedef class ic_test_cwf;
  typedef class ic_test_cwf_merge;
  typedef class ic_test_cwf_err;
  typedef class ic_test_fencei_refill;
  typedef class ic_test;

  `include "ic_vifs.svh"
  `include "ic_cfg.svh"
  `include "ic_ref_model.svh"
  `include "ic_fetch_agent.svh"
  `include "ic_l1_port_monitor.svh"
  `include "ic_refill_checker.svh"
  `include "ic_env.svh"
  `include "ic_test.svh"
  `include "ic_test_random.svh"
  `include "ic_test_merge.svh"
  `include "ic_test_err.svh"
  `include "ic_test_perf_loop.svh"
  `include "ic_test_perf_miss.svh"
  `include "ic_test_alloc_order.svh"
  `include "ic_test_hit_refill.svh"
  `include "ic_test_cwf.svh"
  `include "ic_test_cwf_merge.svh"
  `include "ic_test_cwf_err.svh"
  `include "ic_test_fencei_refill.svh"
endpackage
