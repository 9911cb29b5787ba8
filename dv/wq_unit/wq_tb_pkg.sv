// wq_tb_pkg: the classes of the work-queue dispatcher's register bench (tb_wq_unit).
package wq_tb_pkg;
  `include "wq_model.svh"
  `include "wq_test.svh"
endpackage
