// top_unit_base: the base of the event-unit and work-queue tests at the top level. Every core
// runs a program with a unit part (tb_unit_begin .. tb_unit_end, top_unit.h) that the Spike
// comparison leaves out, followed by top_prog.S's workload. Host helpers: register accesses to
// the event, interrupt-controller and work-queue pages (every answer is compared with the unit
// models by the unit monitor; here only the response code is checked against the expectation),
// the cores' result words and the host's flag words in region 7 of the scratchpad (top_unit.h:
// UNIT_RES, UNIT_FLAGS), and waits on them. The test fails if the unit monitor is not active
// (dl_cluster without the units).
class top_unit_base extends top_test_base;
  localparam int unsigned ResWords = 16;

  function new(top_cfg cfg);
    super.new(cfg);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      env.skip_range(c, env.prog_symbol(c, "tb_unit_begin"), env.prog_symbol(c, "tb_unit_end"));
    end
    env.rpt.check(env.unit_mon.present(), "the cluster has no event unit or work queues to test");
  endfunction

  function logic [31:0] res_addr(int unsigned core, int unsigned word);
    return cfg.spm_shared() + 32'h40 + 32'(32'h40 * core) + 32'(4 * word);
  endfunction

  function logic [31:0] flag_addr(int unsigned word);
    return cfg.spm_shared() + 32'h20 + 32'(4 * word);
  endfunction

  task reg_write(dl_pkg::dl_page_e page, logic [11:0] offset, logic [31:0] value,
                 input logic [1:0] want = 2'b00);
    logic [1:0] resp;
    env.host.write32(cfg.slv_reg(page, offset), value, resp);
    env.expect_resp($sformatf("write page %0d offset %h", page, offset), resp, want);
  endtask

  task reg_read(dl_pkg::dl_page_e page, logic [11:0] offset, output logic [31:0] value,
                input logic [1:0] want = 2'b00);
    logic [1:0] resp;
    env.host.read32(cfg.slv_reg(page, offset), value, resp);
    env.expect_resp($sformatf("read page %0d offset %h", page, offset), resp, want);
  endtask

  task res_read(int unsigned core, int unsigned word, output logic [31:0] value);
    logic [1:0] resp;
    env.host.read32(cfg.slv_spm(res_addr(core, word)), value, resp);
    env.expect_resp($sformatf("result word %0d of core%0d", word, core), resp, 2'b00);
  endtask

  task flag_write(int unsigned word, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(cfg.slv_spm(flag_addr(word)), value, resp);
    env.expect_resp($sformatf("flag word %0d", word), resp, 2'b00);
  endtask

  // Waits until every core's result word 0 (its phase) is at least phase, or a core has left
  // (done), polling every poll_cycles core cycles.
  task wait_phase(logic [31:0] phase, int unsigned poll_cycles = 200);
    bit all;
    all = 1'b0;
    while (!all) begin
      all = 1'b1;
      for (int unsigned c = 0; c < cfg.num_cores; c++) begin
        logic [31:0] v;
        if (env.mon[c].done) continue;
        res_read(c, 0, v);
        if (v < phase) all = 1'b0;
      end
      if (!all) repeat (poll_cycles) @(posedge env.ctrl.clk_core_i);
    end
  endtask

  // Before boot: the shared counter word, the flag words and every core's phase word at 0 (the
  // scratchpad starts with random contents).
  task clear_shared();
    logic [1:0] resp;
    env.host.write32(cfg.slv_spm(cfg.spm_shared() + 32'h10), 32'h0, resp);
    env.expect_resp("counter word", resp, 2'b00);
    for (int unsigned w = 0; w < 8; w++) flag_write(w, 32'h0);
    // a core's phase word, left from a run before a reset
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      env.host.write32(cfg.slv_spm(res_addr(c, 0)), 32'h0, resp);
      env.expect_resp("phase word", resp, 2'b00);
    end
    // the cores write their phase words where Spike does not see them: the model forgets them
    cycles(2);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      for (int b = 0; b < 4; b++) begin
        dl_cluster_model_spm_forget(env.host_sb.model, env.host_sb.spm_offset(res_addr(c, 0)) + b);
      end
    end
  endtask

  task cycles(int unsigned n);
    repeat (n) @(posedge env.ctrl.clk_core_i);
  endtask
endclass
