// top_test_wq_group: a group pops. Pair 0 (cores 0 and N/2) is formed by the host before
// FETCH_EN and runs core 0's top_wq.c with blocking pops only; the other cores run their own.
// Queue 1 has the helper's affinity bit only; queue 0 core 0's only (flow-offload; at
// board-mgmt, whose two queues must serve core 2 too, every core's but the helper's); the
// others every core's.
// The group pops as its main logical core (work-queue document, eligible queues: src is the
// main slot): it takes queue 0's descriptors; nobody takes queue 1's while the group exists
// (the helper is no logical core). The redundancy unit's boundary model of the group tests
// runs (no differing bundle in the pair, the helper commits the main core's stream), the unit
// monitor compares every pop with the work-queue model. End checks: every descriptor of the
// queues 0 and 2.. popped exactly once, none by the helper's slot, queue 0's only by slot 0;
// queue 1 still holds every descriptor stored into it; each program's result words.
class top_test_wq_group extends top_group_base;
  top_wq_agent agent;
  int unsigned nq;
  int unsigned depth;
  int unsigned helper_core;

  function new(top_cfg cfg);
    super.new(cfg);
    agent = new(cfg, env.host);
    nq    = cfg.cfg.NumQueues;
    depth = cfg.cfg.QueueDepth;
    pair_on[0] = 1'b1;
    update_groups();
    follow_mains();
    helper_core = pair_member(0, 1);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      env.skip_range(c, env.prog_symbol(main_of[c], "tb_unit_begin"), env.prog_symbol(
                     main_of[c], "tb_unit_end"));
    end
    env.rpt.check(env.unit_mon.present(), "the cluster has no work queues to test");
  endfunction

  function logic [31:0] res_addr(int unsigned core, int unsigned word);
    return cfg.spm_shared() + 32'h40 + 32'(32'h40 * core) + 32'(4 * word);
  endfunction

  task host_write(logic [31:0] core_addr, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(cfg.slv_spm(core_addr), value, resp);
    env.expect_resp($sformatf("write %h", core_addr), resp, 2'b00);
  endtask

  task wq_write(logic [11:0] offset, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(cfg.slv_reg(dl_pkg::PageWq, offset), value, resp);
    env.expect_resp($sformatf("work-queue write %h", offset), resp, 2'b00);
  endtask

  task wq_read(logic [11:0] offset, output logic [31:0] value);
    logic [1:0] resp;
    env.host.read32(cfg.slv_reg(dl_pkg::PageWq, offset), value, resp);
    env.expect_resp($sformatf("work-queue read %h", offset), resp, 2'b00);
  endtask

  // Counter, flags (blocking pops only) and phase words as top_unit_base sets them.
  task prepare();
    logic [7:0] all;
    all = 8'((1 << cfg.num_cores) - 1);
    host_write(cfg.spm_shared() + 32'h10, 32'h0);
    for (int unsigned w = 0; w < 8; w++) host_write(cfg.spm_shared() + 32'h20 + 32'(4 * w), 0);
    host_write(cfg.spm_shared() + 32'h24, 32'h1);
    for (int unsigned c = 0; c < cfg.num_cores; c++) host_write(res_addr(c, 0), 32'h0);
    repeat (2) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      for (int b = 0; b < 4; b++) begin
        dl_cluster_model_spm_forget(env.host_sb.model, env.host_sb.spm_offset(res_addr(c, 0)) + b);
      end
    end
    for (int unsigned q = 0; q < nq; q++) begin
      logic [7:0] aff;
      // queue 0: core 0 alone where other queues serve the rest (flow-offload), else every
      // core but the helper
      aff = (q == 1) ? 8'(1 << helper_core) : ((q == 0) && (nq > 2)) ? 8'h01 :
          (q == 0) ? (all & ~8'(1 << helper_core)) : all;
      agent.affinity[q] = aff;
      wq_write(12'h100 + 12'(32 * q), {8'h00, aff, 8'h01, 8'h11});
    end
  endtask

  task pushes(int unsigned bursts);
    for (int unsigned i = 0; i < bursts; i++) begin
      logic [1:0] resp;
      int unsigned q;
      int room;
      q    = $urandom_range(nq - 1);
      room = int'(depth) - 1 - dl_wq_occupancy(env.host_sb.model, int'(q));
      if (room > 0) agent.push_burst(q, 0, $urandom_range((room > 8) ? 8 : room, 1), resp);
      repeat ($urandom_range(60, 5)) @(posedge env.ctrl.clk_core_i);
    end
  endtask

  task drain_and_terminate();
    logic [31:0] v;
    logic [1:0] resp;
    int unsigned polls;
    polls = 0;
    do begin
      repeat (200) @(posedge env.ctrl.clk_core_i);
      wq_read(12'h010, v);
      polls++;
    end while (((v & ~32'h2) != 0) && (polls < 1000));
    grpt.check((v & ~32'h2) == 0, $sformatf("queues never drained: WQ_NONEMPTY %h", v));
    // one terminate per logical core (the pair is one), through a queue of every core
    agent.push_burst((nq > 2) ? 2 : 0, 0, cfg.num_cores - 1, resp, top_wq_agent::TagTerminate);
    env.expect_resp("terminate burst", resp, 2'b00);
  endtask

  task check_pops();
    longint stored[int unsigned];
    longint popped[int unsigned];
    longint q1_stored;
    logic [31:0] v;
    q1_stored = 0;
    foreach (env.unit_mon.push_stored[i]) begin
      logic [63:0] d;
      d = env.unit_mon.push_stored[i];
      if (d[63:56] != top_wq_agent::TagWork) continue;
      if (d[31:29] == 3'd1) q1_stored++;
      else stored[d[28:0]]++;
    end
    foreach (env.unit_mon.pop_low[i]) begin
      int unsigned s;
      s = env.unit_mon.pop_src[i];
      popped[env.unit_mon.pop_low[i][28:0]]++;
      grpt.check(s != helper_core, "the helper's slot popped a descriptor");
      grpt.check(env.unit_mon.pop_low[i][31:29] != 3'd1, $sformatf(
                 "slot %0d popped from queue 1 (the helper's affinity only)", s));
      if ((env.unit_mon.pop_low[i][31:29] == 3'd0) && (nq > 2)) begin
        grpt.check(s == 0, $sformatf("slot %0d popped from queue 0 (core 0's affinity only)", s));
      end
    end
    foreach (stored[k]) begin
      grpt.check(popped.exists(k) && (popped[k] == stored[k]), $sformatf(
                 "descriptor serial %0d stored %0d times, popped %0d",
                 k,
                 stored[k],
                 popped.exists(
                   k
                 ) ? popped[k] : 0
                 ));
    end
    wq_read(12'h108 + 12'(32 * 1), v);
    grpt.check(longint'(v[15:0]) == q1_stored, $sformatf(
               "queue 1 holds %0d descriptors, %0d were stored", v[15:0], q1_stored));
    grpt.check(q1_stored > 0, "nothing was stored into queue 1");
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      logic [31:0] r;
      logic [ 1:0] resp;
      if (helper[c]) continue;
      env.host.read32(cfg.slv_spm(res_addr(c, 0)), r, resp);
      grpt.check(r == 4, $sformatf("program of core%0d ended in phase %0d", c, r));
    end
    $display("group pops: %0d pops, %0d stored into queue 1 and kept", env.unit_mon.pops_seen,
             q1_stored);
  endtask

  virtual task body();
    fork
      model_run();
    join_none
    prepare();
    set_modes();
    env.boot();
    pushes((nq > 2) ? 200 : 120);
    drain_and_terminate();
    wait_ends();
    check_pops();
    end_run();
    finish();
  endtask
endclass
