// slv_tb_pkg: classes of the slave-port test bench (tb_slave_port): configuration, reference
// decode, lane, register and push models, scoreboard, burst generator, environment and tests.
package slv_tb_pkg;
  // A lane access the scoreboard expects, in order per lane and direction.
  typedef struct {
    logic [31:0] addr;
    logic        we;
    logic [3:0]  be;
    logic [31:0] wdata;
    logic [1:0]  cls;
    int unsigned serial;
    int unsigned beat;
  } slv_lane_exp_t;

  // A register access the scoreboard expects, in order per direction.
  typedef struct {
    logic [7:0]  page;
    logic [11:0] offset;
    logic        we;
    logic [3:0]  be;
    logic [31:0] wdata;
    int unsigned serial;
  } slv_reg_exp_t;

  // A push the scoreboard expects on the work-queue push port, in order.
  typedef struct {
    logic [2:0]  queue_idx;
    logic [63:0] data;
    int unsigned serial;
  } slv_push_exp_t;

  `include "slv_cfg.svh"
  `include "slv_ref.svh"
  `include "slv_scoreboard.svh"
  `include "slv_lane_model.svh"
  `include "slv_reg_model.svh"
  `include "slv_push_model.svh"
  `include "slv_seq.svh"
  `include "slv_env.svh"
  `include "slv_test_random.svh"
  `include "slv_test_perf.svh"
endpackage
