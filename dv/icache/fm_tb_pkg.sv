// fm_tb_pkg: classes of the fabric-master unit test bench (tb_fabric_mst).
package fm_tb_pkg;
  typedef class fm_test;
  typedef class fm_test_random;
  typedef class fm_test_regs;
  typedef class fm_test_arb;
  typedef class fm_test_counters;
  typedef class fm_test_counters_clear;
  typedef class fm_test_stream;

  `include "fm_vifs.svh"
  `include "fm_cfg.svh"
  `include "fm_regulator_model.svh"
  `include "fm_burst_master.svh"
  `include "fm_word_master.svh"
  `include "fm_reg_master.svh"
  `include "fm_mst_monitor.svh"
  `include "fm_env.svh"
  `include "fm_test.svh"
  `include "fm_test_random.svh"
  `include "fm_test_regs.svh"
  `include "fm_test_arb.svh"
  `include "fm_test_counters.svh"
  `include "fm_test_counters_clear.svh"
  `include "fm_test_stream.svh"
endpackage
